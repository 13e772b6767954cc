rtl/read/gxa_read_port.sv
