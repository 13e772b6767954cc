rtl/common/gxa_pkg.sv
dv/model/gxa_ref_pkg.sv
dv/model/gxa_ref.c
dv/unit/ref_model/tb_ref_model.sv
