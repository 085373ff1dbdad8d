dv/cover/rb_cover_filter.sv
dv/cover/rb_cover_filter_lookup.sv
dv/cover/rb_cover_filter_wq.sv
dv/cover/rb_cover_ingress.sv
dv/cover/rb_cover_arbiter.sv
dv/cover/rb_cover_ingress_charges.sv
dv/cover/rb_cover_atomic_alu.sv
dv/cover/rb_cover_slice.sv
dv/cover/rb_cover_stash_filter.sv
dv/cover/rb_cover_stash_decide.sv
dv/cover/rb_cover_trk_resources.sv
dv/cover/rb_cover_regulator.sv
