# Newcomers on forked sequences that fail while they take a context over
seed 315
watchdog hang=1000000
pool pages=1024

# Four long jobs hold the contexts
data addr=0x41_c000_0000 rows=64
data addr=0x41_c400_0000 rows=64
parents addr=0x41_d000_0000 nodes=32 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=64
data addr=0x41_d000_c000 rows=64
SEQ_NEW ten=0 seq=420
APPEND seq=420 tok=64 k=0x41_c000_0000 v=0x41_c400_0000
data addr=0x41_e000_0000 rows=64
data addr=0x41_e400_0000 rows=64
parents addr=0x41_f000_0000 nodes=32 shape=random
data addr=0x41_f000_1000 rows=64
data addr=0x41_f000_8000 rows=64
data addr=0x41_f000_c000 rows=64
SEQ_NEW ten=1 seq=421
APPEND seq=421 tok=64 k=0x41_e000_0000 v=0x41_e400_0000
data addr=0x42_0000_0000 rows=64
data addr=0x42_0400_0000 rows=64
parents addr=0x42_1000_0000 nodes=32 shape=random
data addr=0x42_1000_1000 rows=64
data addr=0x42_1000_8000 rows=64
data addr=0x42_1000_c000 rows=64
SEQ_NEW ten=2 seq=422
APPEND seq=422 tok=64 k=0x42_0000_0000 v=0x42_0400_0000
data addr=0x40_2000_0000 rows=64
data addr=0x40_2400_0000 rows=64
parents addr=0x40_3000_0000 nodes=32 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=64
data addr=0x40_3000_c000 rows=64
SEQ_NEW ten=3 seq=423
APPEND seq=423 tok=64 k=0x40_2000_0000 v=0x40_2400_0000

# Tenants 4 and 5 fork a parent whose last page is partial
data addr=0x40_4000_0000 rows=40
data addr=0x40_4400_0000 rows=40
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=430
APPEND seq=430 tok=40 k=0x40_4000_0000 v=0x40_4400_0000
FORK seq=430 new=431
data addr=0x40_6000_0000 rows=40
data addr=0x40_6400_0000 rows=40
parents addr=0x40_7000_0000 nodes=16 shape=random
data addr=0x40_7000_1000 rows=64
data addr=0x40_7000_8000 rows=16
data addr=0x40_7000_c000 rows=16
SEQ_NEW ten=5 seq=432
APPEND seq=432 tok=40 k=0x40_6000_0000 v=0x40_6400_0000
FORK seq=432 new=433
wait

counters mark
mem read=150..150 write=150..150 rstall=10
TREE seq=420 nodes=32 grp=2 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=421 nodes=32 grp=2 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=422 nodes=32 grp=2 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=OK
TREE seq=423 nodes=32 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
wait cycles=4000

# The first newcomer's vn read fails while it takes a context over, with FREEs of its
# child and parent behind
error read range=0x40_5000_c000..0x40_5000_d000 count=1 beat=middle
TREE seq=431 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=AXI_ERROR
FREE seq=431 expect=OK
FREE seq=430 expect=OK
wait cycles=3000

# The second newcomer's last output write fails, and its child is freed behind it
error write range=0x40_7002_0000..0x40_7002_4000 count=4 resp=decerr
TREE seq=433 nodes=16 grp=4 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=AXI_ERROR
FREE seq=433 expect=OK
wait
error clear
expect errors=2
counters expect spills=moved fills=moved
reg read USED ten=4 expect=0
expect seq=432 pages=1
check

FREE seq=420
FREE seq=421
FREE seq=422
FREE seq=423
FREE seq=432
wait
check
