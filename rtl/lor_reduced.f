+define+LOR_REDUCED
-f rtl/lor_full.f
