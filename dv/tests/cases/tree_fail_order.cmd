# Failed TREEs with an APPEND or a FREE of the same sequence queued behind them
seed 311
pool pages=256
mem read=10..120 write=10..90 rstall=10

data addr=0x40_2000_0000 rows=64
data addr=0x40_2100_0000 rows=64
parents addr=0x40_3000_0000 nodes=20 shape=random
parents addr=0x40_3000_0040 list=-1,0,-1
data addr=0x40_3001_0000 rows=40
data addr=0x40_3002_0000 rows=20
data addr=0x40_3003_0000 rows=20

# Malformed tree, then FREE
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
TREE seq=30 nodes=3 grp=2 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
FREE seq=30 expect=OK
wait
reg read USED ten=3 expect=0

# Quota, then FREE: 20 draft rows over 40 tokens need a fourth page
SEQ_NEW ten=3 seq=31
APPEND seq=31 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
tenant 3 limit=3
TREE seq=31 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=QUOTA_EXCEEDED
FREE seq=31 expect=OK
wait
tenant 3 limit=256
reg read USED ten=3 expect=0

# Pool empty, then APPEND into the partial page, then FREE
SEQ_NEW ten=3 seq=32
APPEND seq=32 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
tenant 5 reserve=253
TREE seq=32 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=POOL_EMPTY
APPEND seq=32 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
TREE seq=32 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=POOL_EMPTY
FREE seq=32 expect=OK
wait
tenant 5 reserve=0
reg read USED ten=3 expect=0

# Failed parent read, then APPEND; failed query read, then FREE
SEQ_NEW ten=3 seq=34
APPEND seq=34 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error read range=0x40_3000_0000..0x40_3000_0040 count=1
TREE seq=34 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
APPEND seq=34 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error clear
error read range=0x40_3001_0000..0x40_3001_2800 count=1 beat=middle resp=decerr
TREE seq=34 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
FREE seq=34 expect=OK
wait
error clear
reg read USED ten=3 expect=0

# Failed draft-row read, then APPEND; failed prefix read, then APPEND; failed draft-row write,
# then FREE
SEQ_NEW ten=3 seq=35
APPEND seq=35 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error read range=0x40_3002_0000..0x40_3002_1400 count=1 beat=first
TREE seq=35 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
APPEND seq=35 tok=2 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error clear
reg read USED ten=3 expect=model
error read range=0x44_0000_0000..0x44_0020_0000 count=1 resp=decerr
TREE seq=35 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
APPEND seq=35 tok=2 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error clear
reg read USED ten=3 expect=model
error write range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=35 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
FREE seq=35 expect=OK
wait
error clear
reg read USED ten=3 expect=0

# Failed table read of a line pushed out of the cache, then APPEND, and again with FREE.
# Sequences 100, 164, 228 and 292 fall in the set of sequence 36.
SEQ_NEW ten=3 seq=36 bt=0x40_0030_0000
APPEND seq=36 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=100
SEQ_NEW ten=3 seq=164
SEQ_NEW ten=3 seq=228
SEQ_NEW ten=3 seq=292
APPEND seq=100 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=164 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=228 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=292 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
wait
# Fail the first two reads of the table line, the read ahead of the TREE at decode and the
# job's own read
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=first
error read range=0x40_0030_0000..0x40_0030_1000 count=2 beat=first
TREE seq=36 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
APPEND seq=36 tok=4 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
error clear
reg read USED ten=3 expect=model
APPEND seq=100 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=164 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=228 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=292 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
wait
# Fail the first two reads of the table line, the read ahead of the TREE at decode and the
# job's own read
error read range=0x40_0030_0000..0x40_0030_1000 count=1 beat=first resp=decerr
error read range=0x40_0030_0000..0x40_0030_1000 count=2 beat=first resp=decerr
TREE seq=36 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
FREE seq=36 expect=OK
wait
error clear
FREE seq=100
FREE seq=164
FREE seq=228
FREE seq=292
wait
reg read USED ten=3 expect=0
check
