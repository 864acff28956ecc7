# Spilled jobs of forked sequences whose fills fail while FREEs of their sequences are pending
seed 318
watchdog hang=1000000
pool pages=512

# Four long jobs on forked children hold the contexts
data addr=0x41_c000_0000 rows=72
data addr=0x41_c400_0000 rows=72
parents addr=0x41_d000_0000 nodes=32 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=64
data addr=0x41_d000_c000 rows=64
SEQ_NEW ten=0 seq=440
APPEND seq=440 tok=72 k=0x41_c000_0000 v=0x41_c400_0000
FORK seq=440 new=441
data addr=0x41_e000_0000 rows=72
data addr=0x41_e400_0000 rows=72
parents addr=0x41_f000_0000 nodes=32 shape=random
data addr=0x41_f000_1000 rows=64
data addr=0x41_f000_8000 rows=64
data addr=0x41_f000_c000 rows=64
SEQ_NEW ten=1 seq=442
APPEND seq=442 tok=72 k=0x41_e000_0000 v=0x41_e400_0000
FORK seq=442 new=443
data addr=0x42_0000_0000 rows=72
data addr=0x42_0400_0000 rows=72
parents addr=0x42_1000_0000 nodes=32 shape=random
data addr=0x42_1000_1000 rows=64
data addr=0x42_1000_8000 rows=64
data addr=0x42_1000_c000 rows=64
SEQ_NEW ten=2 seq=444
APPEND seq=444 tok=72 k=0x42_0000_0000 v=0x42_0400_0000
FORK seq=444 new=445
data addr=0x40_2000_0000 rows=72
data addr=0x40_2400_0000 rows=72
parents addr=0x40_3000_0000 nodes=32 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=64
data addr=0x40_3000_c000 rows=64
SEQ_NEW ten=3 seq=446
APPEND seq=446 tok=72 k=0x40_2000_0000 v=0x40_2400_0000
FORK seq=446 new=447

# Two newcomers
data addr=0x40_4000_0000 rows=40
data addr=0x40_4400_0000 rows=40
parents addr=0x40_5000_0000 nodes=16 shape=random
data addr=0x40_5000_1000 rows=64
data addr=0x40_5000_8000 rows=16
data addr=0x40_5000_c000 rows=16
SEQ_NEW ten=4 seq=454
APPEND seq=454 tok=40 k=0x40_4000_0000 v=0x40_4400_0000
data addr=0x40_6000_0000 rows=40
data addr=0x40_6400_0000 rows=40
parents addr=0x40_7000_0000 nodes=16 shape=random
data addr=0x40_7000_1000 rows=64
data addr=0x40_7000_8000 rows=16
data addr=0x40_7000_c000 rows=16
SEQ_NEW ten=5 seq=455
APPEND seq=455 tok=40 k=0x40_6000_0000 v=0x40_6400_0000
wait

counters mark
mem read=150..150 write=150..150 rstall=10
TREE seq=441 nodes=32 grp=2 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000
TREE seq=443 nodes=32 grp=2 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000
TREE seq=445 nodes=32 grp=2 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000
TREE seq=447 nodes=32 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000
wait cycles=3000

# The next query read of each long job fails, which only a fill makes, and both sequences of
# each long job are freed while the newcomers run
error read range=0x41_d000_1000..0x41_d000_5000 count=1
error read range=0x41_f000_1000..0x41_f000_5000 count=1
error read range=0x42_1000_1000..0x42_1000_5000 count=1
error read range=0x40_3000_1000..0x40_3000_5000 count=1
TREE seq=454 nodes=16 grp=4 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
TREE seq=455 nodes=16 grp=4 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000 expect=OK
wait cycles=2000
FREE seq=441 expect=OK
FREE seq=440 expect=OK
FREE seq=443 expect=OK
FREE seq=442 expect=OK
FREE seq=445 expect=OK
FREE seq=444 expect=OK
FREE seq=447 expect=OK
FREE seq=446 expect=OK
wait
error clear
counters expect spills=moved
reg read USED ten=0 expect=0
reg read USED ten=1 expect=0
reg read USED ten=2 expect=0
reg read USED ten=3 expect=0
FREE seq=454
FREE seq=455
wait
check
