# Ten tenants with TREE jobs on four contexts: contexts are spilled and filled while the others stream
seed 71
mem read=5..20 write=5..20

data addr=0x41_c000_0000 rows=420
data addr=0x41_c100_0000 rows=420
parents addr=0x41_d000_0000 nodes=16 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=16
data addr=0x41_d000_c000 rows=16
SEQ_NEW ten=0 seq=80
APPEND seq=80 tok=420 k=0x41_c000_0000 v=0x41_c100_0000
data addr=0x41_e000_0000 rows=377
data addr=0x41_e100_0000 rows=377
parents addr=0x41_f000_0000 nodes=12 shape=random
data addr=0x41_f000_1000 rows=60
data addr=0x41_f000_8000 rows=12
data addr=0x41_f000_c000 rows=12
SEQ_NEW ten=1 seq=81
APPEND seq=81 tok=377 k=0x41_e000_0000 v=0x41_e100_0000
data addr=0x42_0000_0000 rows=451
data addr=0x42_0100_0000 rows=451
parents addr=0x42_1000_0000 nodes=16 shape=random
data addr=0x42_1000_1000 rows=48
data addr=0x42_1000_8000 rows=16
data addr=0x42_1000_c000 rows=16
SEQ_NEW ten=2 seq=82
APPEND seq=82 tok=451 k=0x42_0000_0000 v=0x42_0100_0000
data addr=0x40_2000_0000 rows=300
data addr=0x40_2100_0000 rows=300
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=8
data addr=0x40_3000_c000 rows=8
SEQ_NEW ten=3 seq=83
APPEND seq=83 tok=300 k=0x40_2000_0000 v=0x40_2100_0000
data addr=0x40_4000_0000 rows=509
data addr=0x40_4100_0000 rows=509
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=84
APPEND seq=84 tok=509 k=0x40_4000_0000 v=0x40_4100_0000
data addr=0x40_6000_0000 rows=333
data addr=0x40_6100_0000 rows=333
parents addr=0x40_7000_0000 nodes=10 shape=random
data addr=0x40_7000_1000 rows=60
data addr=0x40_7000_8000 rows=10
data addr=0x40_7000_c000 rows=10
SEQ_NEW ten=5 seq=85
APPEND seq=85 tok=333 k=0x40_6000_0000 v=0x40_6100_0000
data addr=0x40_8000_0000 rows=470
data addr=0x40_8100_0000 rows=470
parents addr=0x40_9000_0000 nodes=16 shape=random
data addr=0x40_9000_1000 rows=32
data addr=0x40_9000_8000 rows=16
data addr=0x40_9000_c000 rows=16
SEQ_NEW ten=6 seq=86
APPEND seq=86 tok=470 k=0x40_8000_0000 v=0x40_8100_0000
data addr=0x40_a000_0000 rows=402
data addr=0x40_a100_0000 rows=402
parents addr=0x40_b000_0000 nodes=14 shape=random
data addr=0x40_b000_1000 rows=56
data addr=0x40_b000_8000 rows=14
data addr=0x40_b000_c000 rows=14
SEQ_NEW ten=7 seq=87
APPEND seq=87 tok=402 k=0x40_a000_0000 v=0x40_a100_0000
data addr=0x40_c000_0000 rows=365
data addr=0x40_c100_0000 rows=365
parents addr=0x40_d000_0000 nodes=16 shape=random
data addr=0x40_d000_1000 rows=16
data addr=0x40_d000_8000 rows=16
data addr=0x40_d000_c000 rows=16
SEQ_NEW ten=8 seq=88
APPEND seq=88 tok=365 k=0x40_c000_0000 v=0x40_c100_0000
data addr=0x40_e000_0000 rows=488
data addr=0x40_e100_0000 rows=488
parents addr=0x40_f000_0000 nodes=9 shape=random
data addr=0x40_f000_1000 rows=63
data addr=0x40_f000_8000 rows=9
data addr=0x40_f000_c000 rows=9
SEQ_NEW ten=9 seq=89
APPEND seq=89 tok=488 k=0x40_e000_0000 v=0x40_e100_0000
wait

counters mark
mem read=300..500 write=100..300 rstall=10
TREE seq=80 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=81 nodes=12 grp=5 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=82 nodes=16 grp=3 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=OK
TREE seq=83 nodes=8 grp=8 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
TREE seq=84 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
TREE seq=85 nodes=10 grp=6 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=OK
TREE seq=86 nodes=16 grp=2 par=0x40_9000_0000 q=0x40_9000_1000 kn=0x40_9000_8000 vn=0x40_9000_c000 out=0x40_9002_0000 expect=OK
TREE seq=87 nodes=14 grp=4 par=0x40_b000_0000 q=0x40_b000_1000 kn=0x40_b000_8000 vn=0x40_b000_c000 out=0x40_b002_0000 expect=OK
TREE seq=88 nodes=16 grp=1 par=0x40_d000_0000 q=0x40_d000_1000 kn=0x40_d000_8000 vn=0x40_d000_c000 out=0x40_d002_0000 expect=OK
TREE seq=89 nodes=9 grp=7 par=0x40_f000_0000 q=0x40_f000_1000 kn=0x40_f000_8000 vn=0x40_f000_c000 out=0x40_f002_0000 expect=OK
wait
# SPILL_COUNT and FILL_COUNT against the page-level model of the round with stints, spills ahead
# and the furthest-next-visit victim (dv/scripts/sched_model.py). Over both readings of a
# tenant's next visit that the rule leaves open (round order alone, or skipping the picks that
# leave the tenant in debt), stints counted in charged or in array cycles, and drawn setup, spill,
# fill and finalize times, the model gives 30 to 51 spills and as many fills. At STINT 0
# it gives 183 to 196, so a count in the range shows the stints and the victim rule at work.
counters expect spills=30..51 fills=30..51 unfilled=0
check
