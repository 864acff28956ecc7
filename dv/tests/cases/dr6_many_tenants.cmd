# Eight tenants with TREE jobs at a small quantum and long memory latency
seed 61
quantum value=16
mem read=5..20 write=5..20

data addr=0x41_c000_0000 rows=200
data addr=0x41_c100_0000 rows=200
parents addr=0x41_d000_0000 nodes=16 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=16
data addr=0x41_d000_c000 rows=16
SEQ_NEW ten=0 seq=60
APPEND seq=60 tok=200 k=0x41_c000_0000 v=0x41_c100_0000
data addr=0x41_e000_0000 rows=200
data addr=0x41_e100_0000 rows=200
parents addr=0x41_f000_0000 nodes=16 shape=random
data addr=0x41_f000_1000 rows=64
data addr=0x41_f000_8000 rows=16
data addr=0x41_f000_c000 rows=16
SEQ_NEW ten=1 seq=61
APPEND seq=61 tok=193 k=0x41_e000_0000 v=0x41_e100_0000
data addr=0x42_0000_0000 rows=200
data addr=0x42_0100_0000 rows=200
parents addr=0x42_1000_0000 nodes=16 shape=random
data addr=0x42_1000_1000 rows=64
data addr=0x42_1000_8000 rows=16
data addr=0x42_1000_c000 rows=16
SEQ_NEW ten=2 seq=62
APPEND seq=62 tok=186 k=0x42_0000_0000 v=0x42_0100_0000
data addr=0x40_2000_0000 rows=200
data addr=0x40_2100_0000 rows=200
parents addr=0x40_3000_0000 nodes=16 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=16
data addr=0x40_3000_c000 rows=16
SEQ_NEW ten=3 seq=63
APPEND seq=63 tok=179 k=0x40_2000_0000 v=0x40_2100_0000
data addr=0x40_4000_0000 rows=200
data addr=0x40_4100_0000 rows=200
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=64
APPEND seq=64 tok=172 k=0x40_4000_0000 v=0x40_4100_0000
data addr=0x40_6000_0000 rows=200
data addr=0x40_6100_0000 rows=200
parents addr=0x40_7000_0000 nodes=16 shape=random
data addr=0x40_7000_1000 rows=64
data addr=0x40_7000_8000 rows=16
data addr=0x40_7000_c000 rows=16
SEQ_NEW ten=5 seq=65
APPEND seq=65 tok=165 k=0x40_6000_0000 v=0x40_6100_0000
data addr=0x40_8000_0000 rows=200
data addr=0x40_8100_0000 rows=200
parents addr=0x40_9000_0000 nodes=16 shape=random
data addr=0x40_9000_1000 rows=64
data addr=0x40_9000_8000 rows=16
data addr=0x40_9000_c000 rows=16
SEQ_NEW ten=6 seq=66
APPEND seq=66 tok=158 k=0x40_8000_0000 v=0x40_8100_0000
data addr=0x40_a000_0000 rows=200
data addr=0x40_a100_0000 rows=200
parents addr=0x40_b000_0000 nodes=16 shape=random
data addr=0x40_b000_1000 rows=64
data addr=0x40_b000_8000 rows=16
data addr=0x40_b000_c000 rows=16
SEQ_NEW ten=7 seq=67
APPEND seq=67 tok=151 k=0x40_a000_0000 v=0x40_a100_0000
wait

mem read=300..500 write=100..300 rstall=10
TREE seq=60 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=61 nodes=16 grp=4 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=62 nodes=16 grp=4 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=OK
TREE seq=63 nodes=16 grp=4 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
TREE seq=64 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
TREE seq=65 nodes=16 grp=4 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=OK
TREE seq=66 nodes=16 grp=4 par=0x40_9000_0000 q=0x40_9000_1000 kn=0x40_9000_8000 vn=0x40_9000_c000 out=0x40_9002_0000 expect=OK
TREE seq=67 nodes=16 grp=4 par=0x40_b000_0000 q=0x40_b000_1000 kn=0x40_b000_8000 vn=0x40_b000_c000 out=0x40_b002_0000 expect=OK
wait
check
