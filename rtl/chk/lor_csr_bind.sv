// Register block checker binding
bind lor_csr lor_csr_chk u_lor_csr_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .paddr_i(paddr_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .pwdata_i(pwdata_i),
    .pstrb_i(pstrb_i),
    .prdata_o(prdata_o),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o),
    .tb_i(tb_i),
    .dp_csr_ready_i(dp_csr_ready_i),
    .csr_all_cfg_o(csr_all_cfg_o),
    .irq_status_q(irq_status_q),
    .irq_set(irq_set),
    .irq_clear(irq_clear),
    .irq_enable(irq_enable)
);
