-f rtl/common.f
-f rtl/ctrl.f
rtl/assert/gxa_csr_chk.sv
dv/unit/csr/tb_csr.sv
