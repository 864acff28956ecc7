# Failed table reads of APPEND and ACCEPT on a forked sequence whose partial page is shared
seed 314
pool pages=256
mem read=20..200 write=20..150

data addr=0x40_2000_0000 rows=64
data addr=0x40_2100_0000 rows=64
parents addr=0x40_3000_0000 nodes=12 shape=random
data addr=0x40_3001_0000 rows=12
data addr=0x40_3002_0000 rows=12
data addr=0x40_3003_0000 rows=12

# The child's table lines are only in memory after its FORK
SEQ_NEW ten=3 seq=20 bt=0x40_0030_0000
APPEND seq=20 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=20 new=21 bt=0x40_0031_0000 expect=OK
wait
expect seq=20 pages=2

# The APPEND's lookup fails, whether or not its copy was reserved
error read range=0x40_0031_0000..0x40_0031_1000 count=1 beat=first
APPEND seq=21 tok=5 k=0x40_2000_0000 v=0x40_2100_0000 expect=AXI_ERROR
ACCEPT seq=21 path= expect=OK
wait
error clear
expect seq=20 pages=2
expect seq=21 pages=2
check

# A FORK of the child, then a TREE on it, with the child's lines pushed out of the cache by
# sequences 85, 149, 213 and 277
FORK seq=21 new=22 bt=0x40_0032_0000 expect=OK
wait
expect seq=20 pages=3
TREE seq=21 nodes=12 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
SEQ_NEW ten=3 seq=85
SEQ_NEW ten=3 seq=149
SEQ_NEW ten=3 seq=213
SEQ_NEW ten=3 seq=277
APPEND seq=85 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=149 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=213 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=277 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
wait
check

# The ACCEPT's lookup fails, and the FREE of the grandchild behind it frees its share
error read range=0x40_0031_0000..0x40_0031_1000 count=1 beat=middle resp=decerr
ACCEPT seq=21 path=0,4,9 expect=AXI_ERROR
FREE seq=22 expect=OK
wait
error clear
check
ACCEPT seq=21 path=0,4 expect=OK
FREE seq=20 expect=OK
wait
check
FREE seq=21
FREE seq=85
FREE seq=149
FREE seq=213
FREE seq=277
wait
reg read USED ten=3 expect=0
check
