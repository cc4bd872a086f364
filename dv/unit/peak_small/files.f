+define+TB_PEAK_LOG2N_MAX=10
+define+TB_PEAK_LOG2_BLOCKS=6
-f rtl/peak/peak.f
-f dv/macros/macros.f
dv/sva/xt_peak_sva.sv
dv/sva/xt_peak_bind.sv
dv/unit/peak/tb_xt_peak.sv
