// Large build: 64 cores, 8 rails, 16 events
-GNUM_CORES=64
-GNUM_RAILS=8
-GNUM_EVENTS=16
-f rtl/msk_pmu.f
