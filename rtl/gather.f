rtl/gather/gxa_gather_pkg.sv
rtl/gather/gxa_gather_skid.sv
rtl/gather/gxa_gather_query.sv
rtl/gather/gxa_gather_rows.sv
rtl/gather/gxa_gather.sv
rtl/gather/gxa_query_buf.sv
