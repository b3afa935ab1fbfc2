-f dv/unit/builder/egress.f
dv/unit/builder/tb.sv
