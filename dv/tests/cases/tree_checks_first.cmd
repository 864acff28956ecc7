# A TREE's first prefix read fails while its parent array is held back
seed 316
pool pages=256
mem read=10..40 write=10..40

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0040 list=-1,0,-1
data addr=0x40_3001_0000 rows=6
data addr=0x40_3002_0000 rows=3
data addr=0x40_3003_0000 rows=3
data addr=0x40_4000_0000 rows=40
data addr=0x40_4100_0000 rows=40
parents addr=0x40_5000_0000 nodes=20 shape=random
data addr=0x40_5001_0000 rows=40
data addr=0x40_5002_0000 rows=20
data addr=0x40_5003_0000 rows=20
data addr=0x40_6000_0000 rows=40
data addr=0x40_6100_0000 rows=40
parents addr=0x40_7000_0000 nodes=20 shape=random
data addr=0x40_7001_0000 rows=40
data addr=0x40_7002_0000 rows=20
data addr=0x40_7003_0000 rows=20

# Each case on a tenant of its own, which has had no job yet
SEQ_NEW ten=3 seq=40
APPEND seq=40 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=41
APPEND seq=41 tok=40 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=5 seq=42
APPEND seq=42 tok=40 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
wait

# Malformed tree
hold read range=0x40_3000_0040..0x40_3000_0080
error read range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=40 nodes=3 grp=2 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
wait cycles=3000
hold release
wait
error clear
reg read USED ten=3 expect=3

# Quota: 20 draft rows need a fourth page
tenant 4 limit=3
hold read range=0x40_5000_0000..0x40_5000_0040
error read range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=41 nodes=20 grp=2 par=0x40_5000_0000 q=0x40_5001_0000 kn=0x40_5002_0000 vn=0x40_5003_0000 out=0x40_5004_0000 expect=QUOTA_EXCEEDED
wait cycles=3000
hold release
wait
error clear
reg read USED ten=4 expect=3

# Empty pool
tenant 6 reserve=247
hold read range=0x40_7000_0000..0x40_7000_0040
error read range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=42 nodes=20 grp=2 par=0x40_7000_0000 q=0x40_7001_0000 kn=0x40_7002_0000 vn=0x40_7003_0000 out=0x40_7004_0000 expect=POOL_EMPTY
wait cycles=3000
hold release
wait
error clear
tenant 6 reserve=0
reg read USED ten=5 expect=3
FREE seq=40 expect=OK
FREE seq=41 expect=OK
FREE seq=42 expect=OK
wait
check
