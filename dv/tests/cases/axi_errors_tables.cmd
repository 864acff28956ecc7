# Failed child-table writes, cache fills and write-backs, each followed by serving steps of
# tenants 3 and 4
seed 72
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

# Child-table write, SLVERR and DECERR: the FORK fails, the child and its slot stay free
error write range=0x40_0031_0000..0x40_0031_1000 count=1 resp=slverr
FORK seq=20 new=21 bt=0x40_0031_0000 expect=AXI_ERROR
wait
error clear
error write range=0x40_0031_0000..0x40_0031_1000 count=1 resp=decerr
FORK seq=20 new=21 bt=0x40_0031_0000 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=1
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FREE seq=41
wait

# Cache fill of the child's table, whose lines the walk wrote to memory only
FORK seq=20 new=21 bt=0x40_0031_0000 expect=OK
wait
error read range=0x40_0031_0000..0x40_0031_1000 count=1 beat=first
APPEND seq=21 tok=5 k=0x40_2000_0000 v=0x40_2100_0000 expect=AXI_ERROR
wait
error clear
# Fail the first two reads of the line, since the engine may read it once ahead of the job at
# decode
error read range=0x40_0031_0000..0x40_0031_1000 count=1 beat=first resp=decerr
error read range=0x40_0031_0000..0x40_0031_1000 count=2 beat=first resp=decerr
TREE seq=21 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait
error clear
expect seq=20 pages=2
APPEND seq=21 tok=5 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
TREE seq=21 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3004_0000 expect=OK
ACCEPT seq=21 path=0,2,7,11 expect=OK
FREE seq=21 expect=OK
wait

# Write-back, DECERR: sequences 86, 150, 214 and 278 evict the dirty line of sequence 22
SEQ_NEW ten=3 seq=22 bt=0x40_0032_0000
APPEND seq=22 tok=40 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=86
SEQ_NEW ten=3 seq=150
SEQ_NEW ten=3 seq=214
SEQ_NEW ten=3 seq=278
wait
error write range=0x40_0032_0000..0x40_0032_1000 resp=decerr
APPEND seq=86 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=150 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=214 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=278 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
wait
wait cycles=200
error clear
reg read FAULT_SEQ ten=3 expect=0x80000016
APPEND seq=22 tok=4 k=0x40_2000_0000 v=0x40_2100_0000 expect=AXI_ERROR
FORK seq=22 new=23 expect=AXI_ERROR
wait

# Serving steps of both tenants afterwards
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4204_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3006_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
wait
check
