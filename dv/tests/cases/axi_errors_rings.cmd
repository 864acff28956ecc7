# Failed descriptor reads, completion writes and MSI writes of tenant 5 beside serving steps of
# tenants 3 and 4, SLVERR and DECERR on the first and on a middle beat
seed 71
mem read=5..40 write=5..40 rstall=5

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23
data addr=0x40_6000_0000 rows=40
data addr=0x40_6100_0000 rows=40

# Descriptor read, SLVERR on the first beat, while tenants 3 and 4 serve
error read range=0x40_0114_0000..0x40_0114_1000 count=1 beat=first
SEQ_NEW ten=5 seq=50
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait ten=3
expect pending=1 ten=5
reg read RING_STATUS ten=5 mask=3 expect=3
reg read SQ_HEAD ten=5 expect=0
reg write RING_CTRL ten=5 value=3
wait ten=5

# Descriptor read, DECERR on the middle beat
error read range=0x40_0114_0000..0x40_0114_1000 count=1 beat=middle resp=decerr
APPEND seq=50 tok=5 k=0x40_6000_0000 v=0x40_6100_0000
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FREE seq=41
wait ten=4
expect pending=1 ten=5
reg read RING_STATUS ten=5 mask=3 expect=3
reg write RING_CTRL ten=5 value=3
wait ten=5

# Completion write, DECERR, then SLVERR after clearing the halt
error write range=0x40_0185_0000..0x40_0185_0400 count=1 resp=decerr
APPEND seq=50 tok=5 k=0x40_6000_0a00 v=0x40_6100_0a00 expect=OK
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3004_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait
wait cycles=100
reg read RING_STATUS ten=5 mask=5 expect=5
reg write RING_CTRL ten=5 value=3
error write range=0x40_0185_0000..0x40_0185_0400 count=1 resp=slverr
APPEND seq=50 tok=5 k=0x40_6000_1400 v=0x40_6100_1400 expect=OK
wait
wait cycles=100
reg read RING_STATUS ten=5 mask=5 expect=5
reg write RING_CTRL ten=5 value=3

# MSI write, SLVERR and DECERR, the ring goes on
error write range=0x40_0000_0140..0x40_0000_0144 count=1 resp=slverr
APPEND seq=50 tok=5 k=0x40_6000_1e00 v=0x40_6100_1e00 expect=OK
wait
error write range=0x40_0000_0140..0x40_0000_0144 count=1 resp=decerr
APPEND seq=50 tok=5 k=0x40_6000_2800 v=0x40_6100_2800 expect=OK
wait
wait cycles=100
reg read RING_STATUS ten=5 mask=9 expect=8

# Serving steps of every tenant afterwards
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4204_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
APPEND seq=50 tok=10 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FREE seq=50 expect=OK
wait
reg read FAULT_COUNT expect=6
check
