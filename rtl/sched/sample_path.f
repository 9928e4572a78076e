-f rtl/ingest/ingest.f
-f rtl/agc/agc.f
-f rtl/timing/timing.f
-f rtl/sched/sched.f
