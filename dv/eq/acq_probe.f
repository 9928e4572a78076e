-f dv/top/acq.f
dv/eq/eq_tap_probe.sv
