+incdir+rtl
-f dv/macros/macros.f
dv/gate/tb_xreset.sv
