# Failed TREEs with an ACCEPT or a FORK of the same sequence right behind them
seed 321
pool pages=256
mem read=300..500 write=100..300 rstall=10

data addr=0x40_2000_0000 rows=64
data addr=0x40_2100_0000 rows=64
parents addr=0x40_3000_0000 nodes=20 shape=random
parents addr=0x40_3000_0040 list=-1,0,-1
data addr=0x40_3001_0000 rows=40
data addr=0x40_3002_0000 rows=20
data addr=0x40_3003_0000 rows=20

SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# Malformed tree
TREE seq=30 nodes=3 grp=2 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
ACCEPT seq=30 path= expect=OK
wait

# Quota
tenant 3 limit=3
TREE seq=30 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=QUOTA_EXCEEDED
ACCEPT seq=30 path= expect=OK
wait
tenant 3 limit=256

# Failed parent read
error read range=0x40_3000_0000..0x40_3000_0040 count=1
TREE seq=30 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
ACCEPT seq=30 path= expect=OK
wait
error clear
FREE seq=30 expect=OK
wait

# Malformed tree over an empty sequence, with a FORK and an ACCEPT behind it while its parent
# array is held back
SEQ_NEW ten=3 seq=31
wait
hold read range=0x40_3000_0040..0x40_3000_0080
TREE seq=31 nodes=3 grp=2 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
FORK seq=31 new=32 expect=OK
ACCEPT seq=31 path= expect=OK
wait cycles=5000
hold release
wait
FREE seq=31 expect=OK
FREE seq=32 expect=OK
wait
check
