-f rtl/rb_macros_sim.f
dv/tb/gate/rb_gate_reset_tb.sv
