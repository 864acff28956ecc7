UNITS += sched
sched_DUT := yr_sched
sched_C :=
sched_SEEDS := 1 2 3
