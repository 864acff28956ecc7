# Failed APPEND source reads, page writes and copy-on-write transfers, the order of APPEND's own
# statuses, and serving steps of tenant 4 after each
seed 73
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=200
data addr=0x40_2100_0000 rows=200
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23

SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# Source read of k, SLVERR on the first beat
error read range=0x40_2000_1400..0x40_2000_2000 count=1 beat=first
APPEND seq=30 tok=60 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Source read of v, DECERR on a middle beat
error read range=0x40_2100_1400..0x40_2100_2000 count=1 beat=middle resp=decerr
APPEND seq=30 tok=60 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Page write, SLVERR and DECERR
error write range=0x44_0000_0000..0x44_0200_0000 count=1
APPEND seq=30 tok=60 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
error write range=0x44_0000_0000..0x44_0200_0000 count=3 resp=decerr
APPEND seq=30 tok=60 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FREE seq=41
wait

# Copy-on-write of the shared partial page: a failed read of the old page, then a failed write
FORK seq=30 new=31 expect=OK
wait
error read range=0x44_0000_0000..0x44_0200_0000 count=1 beat=first
APPEND seq=30 tok=5 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
error write range=0x44_0000_0000..0x44_0200_0000 count=1 resp=decerr
APPEND seq=31 tok=5 k=0x40_2000_1400 v=0x40_2100_1400 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
APPEND seq=30 tok=5 k=0x40_2000_1400 v=0x40_2100_1400 expect=OK
APPEND seq=31 tok=5 k=0x40_2000_1400 v=0x40_2100_1400 expect=OK
wait

# Quota before the pool and both before a transfer: a failure armed on the sources never fires
tenant 3 limit=8
tenant 5 reserve=4090
error read range=0x40_2000_0000..0x40_2200_0000 count=1
APPEND seq=30 tok=200 k=0x40_2000_0000 v=0x40_2100_0000 expect=QUOTA_EXCEEDED
wait
tenant 3 limit=4096
APPEND seq=30 tok=200 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
tenant 5 reserve=0
APPEND seq=30 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=AXI_ERROR
wait
error clear

# Serving step of tenant 4 and more rows on both sequences
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4204_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
APPEND seq=30 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
APPEND seq=31 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
check
