# Serving steps of two tenants side by side, short enough for the netlist build
seed 29
mem read=10..40 write=10..30 rstall=5

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=16
data addr=0x40_3000_8000 rows=8
data addr=0x40_3000_c000 rows=8

data addr=0x41_4000_0000 rows=45
data addr=0x41_4100_0000 rows=45
parents addr=0x41_5000_0000 nodes=12 shape=random
data addr=0x41_5000_1000 rows=24
data addr=0x41_5000_8000 rows=12
data addr=0x41_5000_c000 rows=12

SEQ_NEW ten=3 seq=40
SEQ_NEW ten=12 seq=300
APPEND seq=40 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
APPEND seq=300 tok=45 k=0x41_4000_0000 v=0x41_4100_0000 expect=OK
FORK seq=40 new=41 expect=OK
FORK seq=300 new=301 expect=OK
TREE seq=41 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
TREE seq=301 nodes=12 grp=2 par=0x41_5000_0000 q=0x41_5000_1000 kn=0x41_5000_8000 vn=0x41_5000_c000 out=0x41_5002_0000 expect=OK
ACCEPT seq=41 path=0,1 expect=OK
ACCEPT seq=301 path=0,2 expect=OK
FREE seq=40 expect=OK
FREE seq=300 expect=OK
wait
FREE seq=41 expect=OK
FREE seq=301 expect=OK
wait
check
