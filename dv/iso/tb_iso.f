-f rtl/ipn.f
-f dv/macros/macros.f
dv/iso/iso_port_if.sv
dv/iso/iso_mgmt_if.sv
dv/iso/iso_pkg.sv
dv/iso/tb_iso.sv
