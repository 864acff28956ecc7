# A TREE that fails on its first prefix read while its draft rows are still being written, and a
# FREE queued behind it whose walk read fails: the sequence never becomes READING, so the FREE
# waits, the job releases its own draft rows and S is 0 afterwards
seed 96
mem read=5..30 write=5..30
pool pages=256

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2100_0000 rows=1000
parents addr=0x40_3100_0000 nodes=20 shape=random
data addr=0x40_3100_1000 rows=20
data addr=0x40_3100_8000 rows=20
data addr=0x40_3100_c000 rows=20

# 1,000 tokens in 63 pages, so that 20 draft rows take the partial page and one page more
SEQ_NEW ten=3 seq=12 bt=0x40_0032_0000
APPEND seq=12 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
wait
reg read USED ten=3 expect=63

# Slow writes hold the draft rows back while the first prefix read fails
mem write=1500..1600
error read range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=12 nodes=20 grp=1 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 expect=AXI_ERROR
wait cycles=1000
error read range=0x40_0032_0000..0x40_0032_1000 count=1 beat=first
FREE seq=12 expect=AXI_ERROR
wait
error clear
mem write=5..30
expect errors=2

# The draft page is back in the pool, and a new TREE finds S = 0
reg read USED ten=3 expect=63
TREE seq=12 nodes=20 grp=1 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 expect=OK
ACCEPT seq=12 path=0,1 expect=OK
wait
reg read USED ten=3 expect=63
FREE seq=12 expect=OK
wait
reg read USED ten=3 expect=0
check
