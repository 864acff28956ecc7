# Failed reads of a FORK's table walk on the first and on a middle beat, then a serving step
# and a FORK of the same parent
seed 79
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=600
data addr=0x40_2100_0000 rows=600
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

# Build a parent of 600 tokens and push its three table lines out of the cache, since sequences
# 84, 148, 212 and 276 fall in the same sets
SEQ_NEW ten=3 seq=20 bt=0x40_0030_0000
APPEND seq=20 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=84
SEQ_NEW ten=3 seq=148
SEQ_NEW ten=3 seq=212
SEQ_NEW ten=3 seq=276
APPEND seq=84 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=148 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=212 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=276 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
wait

# Walk read, SLVERR on the first beat: the FORK fails and the counts are restored
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=first
FORK seq=20 new=21 bt=0x40_0031_0000 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=1

# Walk read, DECERR on the middle beat
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=middle resp=decerr
FORK seq=20 new=21 bt=0x40_0031_0000 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=1

# Serving step of tenant 4 and a FORK that reads the whole table
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FORK seq=20 new=21 bt=0x40_0031_0000 expect=OK
wait
check
