-f rtl/lgs_common.f
rtl/port_in/lgs_port_in_buf.sv
rtl/port_in/lgs_port_in_desc.sv
rtl/port_in/lgs_port_in.sv
