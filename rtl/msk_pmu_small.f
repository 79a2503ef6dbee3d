// Small build: 16 cores, 2 rails, 8 events
-GNUM_CORES=16
-GNUM_RAILS=2
-GNUM_EVENTS=8
-f rtl/msk_pmu.f
