# FREE of a sequence while its TREE job still reads it
seed 50
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2100_0000 rows=1000
parents addr=0x40_3000_0000 nodes=20 shape=random
data addr=0x40_3000_1000 rows=20
data addr=0x40_3000_8000 rows=20
data addr=0x40_3000_c000 rows=20

SEQ_NEW ten=3 seq=12
APPEND seq=12 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
wait

# The FREE is taken once the draft rows are written and drops the counts at once
mem read=400..500 rstall=10
TREE seq=12 nodes=20 grp=1 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
wait cycles=6000
FREE seq=12 expect=OK
wait fetched ten=3
# Allow the walk's table read at 400 to 500 cycles of latency and the decrements after it
wait cycles=2000
expect pending=2 ten=3
expect seq=12 pages=0

# The pages stay charged until the job retires
reg read USED ten=3 expect=64
wait
reg read USED ten=3 expect=0

# The sequence number and table slot are free again
SEQ_NEW ten=3 seq=12 expect=OK
wait
