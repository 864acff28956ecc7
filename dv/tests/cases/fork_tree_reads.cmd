# Failed setup and draft-row reads of TREEs on forked sequences that share a partial page
seed 319
pool pages=128
mem read=20..200 write=20..150 rstall=10

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=20 shape=random
data addr=0x40_3001_0000 rows=40
data addr=0x40_3002_0000 rows=20
data addr=0x40_3003_0000 rows=20

SEQ_NEW ten=3 seq=70
APPEND seq=70 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=70 new=71 expect=OK
FORK seq=70 new=72 expect=OK
wait
expect seq=70 pages=3

# Parent array read
error read range=0x40_3000_0000..0x40_3000_0040 count=1
TREE seq=71 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
expect seq=70 pages=3

# Query read, middle beat
error read range=0x40_3001_0000..0x40_3001_2800 count=1 beat=middle resp=decerr
TREE seq=71 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
expect seq=70 pages=3
check

# Draft-row reads of kn and vn, each with a FREE of the other child behind
error read range=0x40_3002_0000..0x40_3002_1400 count=1 beat=first
TREE seq=71 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
FREE seq=72 expect=OK
wait
error clear
check
FORK seq=70 new=72 expect=OK
wait
error read range=0x40_3003_0000..0x40_3003_1400 count=1 beat=middle
TREE seq=72 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
FREE seq=72 expect=OK
wait
error clear
check

# Both children go on
TREE seq=71 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3006_0000 expect=OK
ACCEPT seq=71 path=0,3 expect=OK
FREE seq=70 expect=OK
wait
FREE seq=71 expect=OK
wait
reg read USED ten=3 expect=0
check
