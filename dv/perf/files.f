-f dv/tb/files.f
dv/perf/wme_perf_probe.sv
