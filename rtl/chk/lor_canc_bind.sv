// Canceller checker binding, one per echo and NEXT canceller
bind lor_canc_core lor_canc_chk #(
    .NumTaps(NumTaps),
    .HeadTaps(HeadTaps),
    .HeadStatedW(HeadStatedW),
    .TailStatedW(TailStatedW),
    .TailShift(TailShift),
    .OutShift(OutShift),
    .NumLmsLanes(NumLmsLanes)
) u_canc_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .txline_s0_i(txline_s0_i),
    .est_s4_o(est_s4_o),
    .lms_coef_o(lms_coef_o),
    .lms_coef_i(lms_coef_i),
    .lms_wen_i(lms_wen_i)
);
