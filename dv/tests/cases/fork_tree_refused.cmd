# TREEs refused before their copy-on-write on a forked sequence, with a FREE behind each
seed 317
pool pages=64
mem read=20..200 write=20..150 rstall=10

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=20 shape=random
parents addr=0x40_3000_0040 list=-1,0,1,5
data addr=0x40_3001_0000 rows=40
data addr=0x40_3002_0000 rows=20
data addr=0x40_3003_0000 rows=20

# Parent of 40 tokens and three children sharing its partial page
SEQ_NEW ten=3 seq=50
APPEND seq=50 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=50 new=51 expect=OK
FORK seq=50 new=52 expect=OK
FORK seq=50 new=53 expect=OK
wait
expect seq=50 pages=4

# Malformed tree on the first child, then its FREE
TREE seq=51 nodes=4 grp=2 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
FREE seq=51 expect=OK
wait
expect seq=50 pages=3
reg read USED ten=3 expect=3

# Quota: the copy and one more page would make five
tenant 3 limit=4
TREE seq=52 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=QUOTA_EXCEEDED
FREE seq=52 expect=OK
wait
tenant 3 limit=64
expect seq=50 pages=2
reg read USED ten=3 expect=3

# Empty pool: a reserve of 60 leaves one page to spare, and the TREE needs two
tenant 5 reserve=60
TREE seq=53 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=POOL_EMPTY
FREE seq=53 expect=OK
wait
tenant 5 reserve=0
expect seq=50 pages=1
reg read USED ten=3 expect=3
check

# The parent still runs a tree over its own pages
TREE seq=50 nodes=20 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3006_0000 expect=OK
ACCEPT seq=50 path=0,1 expect=OK
wait
FREE seq=50 expect=OK
wait
reg read USED ten=3 expect=0
check
