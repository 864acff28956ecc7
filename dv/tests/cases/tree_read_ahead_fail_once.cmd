# A TREE's first table line fails on its read at decode: the TREE completes OK, FAULT_COUNT + 1
seed 701

data addr=0x40_2000_0000 rows=20
data addr=0x40_2100_0000 rows=20
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=16
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8

SEQ_NEW ten=3 seq=30 bt=0x40_0030_0000
APPEND seq=30 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
reg read FAULT_COUNT expect=0

# Each round forks the sequence, which writes the child's table to memory only, so the TREE on the
# child finds its line uncached

# Round 1, memory latency 5..30
mem read=5..30 write=5..30
FORK seq=30 new=31 bt=0x40_0031_0000 expect=OK
wait
# SLVERR on every beat of the first read of the child's table slot
error read range=0x40_0031_0000..0x40_0031_1000 count=1
TREE seq=31 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
wait
error clear
expect errors=1
expect reads_ahead_failed=1
reg read FAULT_COUNT expect=1
ACCEPT seq=31 path= expect=OK
TREE seq=31 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3005_0000 expect=OK
ACCEPT seq=31 path=0,1 expect=OK
wait

# Round 2, memory latency 60..160
mem read=60..160 write=60..160
FORK seq=30 new=32 bt=0x40_0032_0000 expect=OK
wait
# SLVERR on every beat of the first read of the child's table slot
error read range=0x40_0032_0000..0x40_0032_1000 count=1
TREE seq=32 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
wait
error clear
expect errors=2
expect reads_ahead_failed=2
reg read FAULT_COUNT expect=2
ACCEPT seq=32 path= expect=OK
TREE seq=32 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3005_0000 expect=OK
ACCEPT seq=32 path=0,1 expect=OK
wait

FREE seq=31 expect=OK
FREE seq=32 expect=OK
FREE seq=30 expect=OK
wait
check
