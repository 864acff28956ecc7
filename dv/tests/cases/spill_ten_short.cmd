# Ten tenants with short TREE jobs on four contexts, so that contexts are spilled and filled, and
# every output is scored
seed 73
watchdog cycles=20000000 hang=2000000
mem read=5..20 write=5..20

data addr=0x41_c000_0000 rows=70
data addr=0x41_c100_0000 rows=70
parents addr=0x41_d000_0000 nodes=16 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=16
data addr=0x41_d000_c000 rows=16
SEQ_NEW ten=0 seq=100
APPEND seq=100 tok=70 k=0x41_c000_0000 v=0x41_c100_0000
data addr=0x41_e000_0000 rows=45
data addr=0x41_e100_0000 rows=45
parents addr=0x41_f000_0000 nodes=12 shape=random
data addr=0x41_f000_1000 rows=60
data addr=0x41_f000_8000 rows=12
data addr=0x41_f000_c000 rows=12
SEQ_NEW ten=1 seq=101
APPEND seq=101 tok=45 k=0x41_e000_0000 v=0x41_e100_0000
data addr=0x42_0000_0000 rows=90
data addr=0x42_0100_0000 rows=90
parents addr=0x42_1000_0000 nodes=16 shape=random
data addr=0x42_1000_1000 rows=48
data addr=0x42_1000_8000 rows=16
data addr=0x42_1000_c000 rows=16
SEQ_NEW ten=2 seq=102
APPEND seq=102 tok=90 k=0x42_0000_0000 v=0x42_0100_0000
data addr=0x40_2000_0000 rows=33
data addr=0x40_2100_0000 rows=33
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=8
data addr=0x40_3000_c000 rows=8
SEQ_NEW ten=3 seq=103
APPEND seq=103 tok=33 k=0x40_2000_0000 v=0x40_2100_0000
data addr=0x40_4000_0000 rows=81
data addr=0x40_4100_0000 rows=81
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=104
APPEND seq=104 tok=81 k=0x40_4000_0000 v=0x40_4100_0000
data addr=0x40_6000_0000 rows=52
data addr=0x40_6100_0000 rows=52
parents addr=0x40_7000_0000 nodes=10 shape=random
data addr=0x40_7000_1000 rows=60
data addr=0x40_7000_8000 rows=10
data addr=0x40_7000_c000 rows=10
SEQ_NEW ten=5 seq=105
APPEND seq=105 tok=52 k=0x40_6000_0000 v=0x40_6100_0000
data addr=0x40_8000_0000 rows=64
data addr=0x40_8100_0000 rows=64
parents addr=0x40_9000_0000 nodes=16 shape=random
data addr=0x40_9000_1000 rows=32
data addr=0x40_9000_8000 rows=16
data addr=0x40_9000_c000 rows=16
SEQ_NEW ten=6 seq=106
APPEND seq=106 tok=64 k=0x40_8000_0000 v=0x40_8100_0000
data addr=0x40_a000_0000 rows=40
data addr=0x40_a100_0000 rows=40
parents addr=0x40_b000_0000 nodes=14 shape=random
data addr=0x40_b000_1000 rows=56
data addr=0x40_b000_8000 rows=14
data addr=0x40_b000_c000 rows=14
SEQ_NEW ten=7 seq=107
APPEND seq=107 tok=40 k=0x40_a000_0000 v=0x40_a100_0000
data addr=0x40_c000_0000 rows=77
data addr=0x40_c100_0000 rows=77
parents addr=0x40_d000_0000 nodes=16 shape=random
data addr=0x40_d000_1000 rows=16
data addr=0x40_d000_8000 rows=16
data addr=0x40_d000_c000 rows=16
SEQ_NEW ten=8 seq=108
APPEND seq=108 tok=77 k=0x40_c000_0000 v=0x40_c100_0000
data addr=0x40_e000_0000 rows=58
data addr=0x40_e100_0000 rows=58
parents addr=0x40_f000_0000 nodes=9 shape=random
data addr=0x40_f000_1000 rows=63
data addr=0x40_f000_8000 rows=9
data addr=0x40_f000_c000 rows=9
SEQ_NEW ten=9 seq=109
APPEND seq=109 tok=58 k=0x40_e000_0000 v=0x40_e100_0000
wait

mem read=100..300 write=100..300 rstall=10
TREE seq=100 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=101 nodes=12 grp=5 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=102 nodes=16 grp=3 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=OK
TREE seq=103 nodes=8 grp=8 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
TREE seq=104 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
TREE seq=105 nodes=10 grp=6 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=OK
TREE seq=106 nodes=16 grp=2 par=0x40_9000_0000 q=0x40_9000_1000 kn=0x40_9000_8000 vn=0x40_9000_c000 out=0x40_9002_0000 expect=OK
TREE seq=107 nodes=14 grp=4 par=0x40_b000_0000 q=0x40_b000_1000 kn=0x40_b000_8000 vn=0x40_b000_c000 out=0x40_b002_0000 expect=OK
TREE seq=108 nodes=16 grp=1 par=0x40_d000_0000 q=0x40_d000_1000 kn=0x40_d000_8000 vn=0x40_d000_c000 out=0x40_d002_0000 expect=OK
TREE seq=109 nodes=9 grp=7 par=0x40_f000_0000 q=0x40_f000_1000 kn=0x40_f000_8000 vn=0x40_f000_c000 out=0x40_f002_0000 expect=OK
wait
check
