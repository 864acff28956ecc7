# Failed table reads of FREE walks on the first and on a middle beat, a FREE of a READING
# sequence whose walk fails, and serving steps of tenants 3 and 4 afterwards
seed 84
mem read=5..30 write=5..30
# Keep the pool small, so that the final check reads few page counts
pool pages=256

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2100_0000 rows=1000
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
parents addr=0x40_3100_0000 nodes=20 shape=random
data addr=0x40_3100_1000 rows=20
data addr=0x40_3100_8000 rows=20
data addr=0x40_3100_c000 rows=20
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23

# Build 800 tokens (50 pages, four table lines in one walk burst) shared with a child
SEQ_NEW ten=3 seq=20 bt=0x40_0030_0000
APPEND seq=20 tok=800 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=20 new=21 bt=0x40_0031_0000 expect=OK
wait
expect seq=20 pages=2
reg read AXI_ERROR_COUNT expect=0

# Walk read, SLVERR on the first beat: the FREE fails and no count moves
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=first
FREE seq=20 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=2
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=1

# Walk read, DECERR on a middle beat: the lines before it arrived, but none is counted down
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=middle resp=decerr
FREE seq=20 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=2
reg read USED ten=3 expect=model

# The other two pairs of response and beat
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=first resp=decerr
FREE seq=20 expect=AXI_ERROR
wait
error clear
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=middle
FREE seq=20 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=2
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=4
reg read FAULT_COUNT expect=0

# The sequence is live and unlocked, holds its table slot and has no table fault
SEQ_NEW ten=3 seq=22 bt=0x40_0030_0000 expect=MALFORMED_COMMAND
APPEND seq=20 tok=5 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# A second FREE releases every page once
FREE seq=20 expect=OK
wait
expect seq=21 pages=1
reg read USED ten=3 expect=model
SEQ_NEW ten=3 seq=22 bt=0x40_0030_0000 expect=OK
FREE seq=22 expect=OK
wait

# FREE of a READING sequence whose walk fails completes after the job retires, and the
# sequence keeps its draft rows
SEQ_NEW ten=3 seq=12 bt=0x40_0032_0000
APPEND seq=12 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
wait
mem read=400..500 rstall=10
TREE seq=12 nodes=20 grp=1 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 expect=OK
wait cycles=6000
error read range=0x40_0032_0000..0x40_0032_1000 count=1 beat=first
FREE seq=12 expect=AXI_ERROR
wait
error clear
mem read=5..30 rstall=0
expect seq=12 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=5
ACCEPT seq=12 path=0,3,9 expect=OK
FREE seq=12 expect=OK
wait
reg read USED ten=3 expect=model

# Serving steps of tenants 4 and 3, with the child of the freed sequence still live
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
wait
expect seq=21 pages=1
check
