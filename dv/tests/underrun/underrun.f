+define+GI_ALLOW_UNDERRUN
-f rtl/gi.f
dv/tb/gi_top_tb.sv
