+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_cbuf.v
-f dv/macros/macros.f
dv/unit/cbuf/tb.sv
