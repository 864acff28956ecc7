# Failed TREE setup reads, draft-row reads and writes, stream reads and output writes, the order
# of TREE's own statuses, output rows untouched on failure, and serving steps after each
seed 74
mem read=5..40 write=5..40

data addr=0x40_2000_0000 rows=100
data addr=0x40_2100_0000 rows=100
parents addr=0x40_3000_0000 nodes=23 shape=random
parents addr=0x40_3001_0000 list=-1,0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,-1
data addr=0x40_3000_4000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23

SEQ_NEW ten=3 seq=60
APPEND seq=60 tok=100 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# Parent array read, SLVERR
error read range=0x40_3000_0000..0x40_3000_0040 count=1
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear

# Query read, DECERR on a middle beat
error read range=0x40_3000_4000..0x40_3000_6e00 count=1 beat=middle resp=decerr
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear

# A failed parent read wins over a malformed tree
error read range=0x40_3001_0000..0x40_3001_0040 count=1 beat=first resp=decerr
TREE seq=60 nodes=23 grp=2 par=0x40_3001_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Malformed tree before quota, quota before pool, and no output row written
tenant 3 limit=7
TREE seq=60 nodes=23 grp=2 par=0x40_3001_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=MALFORMED_TREE
wait
tenant 5 reserve=4089
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=QUOTA_EXCEEDED
wait
tenant 3 limit=4096
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=POOL_EMPTY
wait
tenant 5 reserve=0
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FREE seq=41
wait

# Draft-row source read of kn, SLVERR on the first beat, then of vn, DECERR on a middle beat
error read range=0x40_3000_8000..0x40_3000_9700 count=1 beat=first
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
error read range=0x40_3000_c000..0x40_3000_d700 count=1 beat=middle resp=decerr
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Draft-row write, SLVERR
error write range=0x44_0000_0000..0x44_0200_0000 count=1
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Stream read of the prefix, SLVERR on the first beat and DECERR on a middle beat
error read range=0x44_0000_0000..0x44_0200_0000 count=1 beat=first
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
error read range=0x44_0000_0000..0x44_0200_0000 count=3 beat=middle resp=decerr
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model

# Output write, SLVERR then DECERR
error write range=0x40_3002_0000..0x40_3002_2e00 count=1
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
error write range=0x40_3002_0000..0x40_3002_2e00 count=2 resp=decerr
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear

# Serving steps of both tenants afterwards, and the failed sequence goes on
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4204_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
TREE seq=60 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_4000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3004_0000 expect=OK
ACCEPT seq=60 path=0,3,9 expect=OK
wait
check
