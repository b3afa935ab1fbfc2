-f dv/unit/builder/egress.f
dv/coverage/ipn_cov_posted_queue.sv
dv/unit/builder/tb.sv
