-f rtl/common.f
-f rtl/ctrl.f
-f rtl/read.f
-f rtl/gather.f
-f rtl/dequant.f
-f rtl/score.f
-f rtl/acc.f
-f rtl/seq.f
rtl/gxa_top.sv
