# Eight tenants on four contexts with an error on the first spill write of tenant 2 and on the
# first fill read of tenant 5: those two jobs fail with AXI_ERROR, release their draft rows and
# leak no page, and the other six complete
seed 72
mem read=5..20 write=5..20

data addr=0x41_c000_0000 rows=300
data addr=0x41_c100_0000 rows=300
parents addr=0x41_d000_0000 nodes=16 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=16
data addr=0x41_d000_c000 rows=16
SEQ_NEW ten=0 seq=90
APPEND seq=90 tok=300 k=0x41_c000_0000 v=0x41_c100_0000
data addr=0x41_e000_0000 rows=260
data addr=0x41_e100_0000 rows=260
parents addr=0x41_f000_0000 nodes=12 shape=random
data addr=0x41_f000_1000 rows=60
data addr=0x41_f000_8000 rows=12
data addr=0x41_f000_c000 rows=12
SEQ_NEW ten=1 seq=91
APPEND seq=91 tok=260 k=0x41_e000_0000 v=0x41_e100_0000
data addr=0x42_0000_0000 rows=340
data addr=0x42_0100_0000 rows=340
parents addr=0x42_1000_0000 nodes=16 shape=random
data addr=0x42_1000_1000 rows=48
data addr=0x42_1000_8000 rows=16
data addr=0x42_1000_c000 rows=16
SEQ_NEW ten=2 seq=92
APPEND seq=92 tok=340 k=0x42_0000_0000 v=0x42_0100_0000
data addr=0x40_2000_0000 rows=280
data addr=0x40_2100_0000 rows=280
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=8
data addr=0x40_3000_c000 rows=8
SEQ_NEW ten=3 seq=93
APPEND seq=93 tok=280 k=0x40_2000_0000 v=0x40_2100_0000
data addr=0x40_4000_0000 rows=310
data addr=0x40_4100_0000 rows=310
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=94
APPEND seq=94 tok=310 k=0x40_4000_0000 v=0x40_4100_0000
data addr=0x40_6000_0000 rows=270
data addr=0x40_6100_0000 rows=270
parents addr=0x40_7000_0000 nodes=10 shape=random
data addr=0x40_7000_1000 rows=60
data addr=0x40_7000_8000 rows=10
data addr=0x40_7000_c000 rows=10
SEQ_NEW ten=5 seq=95
APPEND seq=95 tok=270 k=0x40_6000_0000 v=0x40_6100_0000
data addr=0x40_8000_0000 rows=330
data addr=0x40_8100_0000 rows=330
parents addr=0x40_9000_0000 nodes=16 shape=random
data addr=0x40_9000_1000 rows=32
data addr=0x40_9000_8000 rows=16
data addr=0x40_9000_c000 rows=16
SEQ_NEW ten=6 seq=96
APPEND seq=96 tok=330 k=0x40_8000_0000 v=0x40_8100_0000
data addr=0x40_a000_0000 rows=290
data addr=0x40_a100_0000 rows=290
parents addr=0x40_b000_0000 nodes=14 shape=random
data addr=0x40_b000_1000 rows=56
data addr=0x40_b000_8000 rows=14
data addr=0x40_b000_c000 rows=14
SEQ_NEW ten=7 seq=97
APPEND seq=97 tok=290 k=0x40_a000_0000 v=0x40_a100_0000
wait

mem read=100..300 write=100..300 rstall=10
error write range=0x40_0202_0000..0x40_0202_8400 count=1
error read range=0x40_0205_0000..0x40_0205_8400 count=1
TREE seq=90 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=91 nodes=12 grp=5 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=92 nodes=16 grp=3 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=AXI_ERROR
TREE seq=93 nodes=8 grp=8 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
TREE seq=94 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
TREE seq=95 nodes=10 grp=6 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=AXI_ERROR
TREE seq=96 nodes=16 grp=2 par=0x40_9000_0000 q=0x40_9000_1000 kn=0x40_9000_8000 vn=0x40_9000_c000 out=0x40_9002_0000 expect=OK
TREE seq=97 nodes=14 grp=4 par=0x40_b000_0000 q=0x40_b000_1000 kn=0x40_b000_8000 vn=0x40_b000_c000 out=0x40_b002_0000 expect=OK
wait
error clear
reg read USED ten=2 expect=model
reg read USED ten=5 expect=model
check
