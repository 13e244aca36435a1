+define+PERF_RUN_MS=10
-f dv/perf/tb_perf_loop.f
