# A TREE job that aborts while FREE of its READING sequence is pending and that FREE's walk
# read fails: the job leaves its draft pages to the FREE, so the sequence keeps them, S keeps
# the node count and every page stays charged until a FREE succeeds
seed 95
mem read=5..30 write=5..30
pool pages=256

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2100_0000 rows=1000
parents addr=0x40_3100_0000 nodes=20 shape=random
data addr=0x40_3100_1000 rows=20
data addr=0x40_3100_8000 rows=20
data addr=0x40_3100_c000 rows=20
parents addr=0x40_3200_0000 nodes=33 shape=random
data addr=0x40_3200_1000 rows=33
data addr=0x40_3200_8000 rows=33
data addr=0x40_3200_c000 rows=33
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23

# 1,000 tokens in 63 pages, so that 20 draft rows take the partial page and one page more
SEQ_NEW ten=3 seq=12 bt=0x40_0032_0000
APPEND seq=12 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=13 bt=0x40_0033_0000
APPEND seq=13 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
wait
reg read USED ten=3 expect=126

# The FREE's walk fails first, then a prefix read of the job
mem read=400..500 rstall=10
TREE seq=12 nodes=20 grp=1 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 expect=AXI_ERROR
wait cycles=6000
error read range=0x40_0032_0000..0x40_0032_1000 count=1 beat=first
FREE seq=12 expect=AXI_ERROR
wait read range=0x40_0032_0000..0x40_0032_1000 timeout=20000
wait cycles=1500
error read range=0x44_0000_0000..0x44_0020_0000 count=1 resp=decerr
wait
error clear
mem read=5..30 rstall=0
expect errors=2

# Sequence 12 keeps its 64 pages at count 1, and its 20 draft rows block a new TREE
reg read USED ten=3 expect=127
reg read USED ten=3 expect=model
expect seq=12 pages=1
TREE seq=12 nodes=20 grp=1 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 expect=MALFORMED_COMMAND
wait

# An ACCEPT of the empty path drops the draft page, and FREE then releases the prefix
ACCEPT seq=12 path= expect=OK
wait
reg read USED ten=3 expect=126
FREE seq=12 expect=OK
wait
reg read USED ten=3 expect=63

# Tenant 4 goes on
FORK seq=40 new=41 expect=OK
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11 expect=OK
FREE seq=40 expect=OK
wait

# The job aborts about when the FREE's walk read fails, in either order
mem read=400..500 rstall=10
TREE seq=13 nodes=33 grp=1 par=0x40_3200_0000 q=0x40_3200_1000 kn=0x40_3200_8000 vn=0x40_3200_c000 out=0x40_3202_0000 expect=AXI_ERROR
wait cycles=6000
error read range=0x40_0033_0000..0x40_0033_1000 count=1 beat=middle resp=decerr
FREE seq=13 expect=AXI_ERROR
wait read range=0x40_0033_0000..0x40_0033_1000 timeout=20000
error read range=0x44_0000_0000..0x44_0020_0000 count=1 resp=slverr beat=middle
wait
error clear
mem read=5..30 rstall=0
expect errors=4

# 33 draft rows take the partial page and two pages more, and a second FREE releases all 65
reg read USED ten=3 expect=65
reg read USED ten=3 expect=model
expect seq=13 pages=1
FREE seq=13 expect=OK
wait
reg read USED ten=3 expect=0
check
