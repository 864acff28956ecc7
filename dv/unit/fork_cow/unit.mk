UNITS += fork_cow
fork_cow_DUT := yr_fork_cow
fork_cow_C :=
fork_cow_SEEDS := 1 2 3
