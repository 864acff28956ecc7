# Forked sequences of six tenants whose TREEs spill and fail on prefix reads and spill writes
seed 313
pool pages=512
mem read=20..150 write=20..120 rstall=10

# Operands of tenants 3 to 8
data addr=0x40_2000_0000 rows=120
data addr=0x40_2100_0000 rows=120
parents addr=0x40_2400_0000 nodes=16 shape=random
data addr=0x40_2400_1000 rows=64
data addr=0x40_2400_8000 rows=16
data addr=0x40_2400_c000 rows=16
data addr=0x40_4000_0000 rows=120
data addr=0x40_4100_0000 rows=120
parents addr=0x40_4400_0000 nodes=16 shape=random
data addr=0x40_4400_1000 rows=64
data addr=0x40_4400_8000 rows=16
data addr=0x40_4400_c000 rows=16
data addr=0x40_6000_0000 rows=120
data addr=0x40_6100_0000 rows=120
parents addr=0x40_6400_0000 nodes=16 shape=random
data addr=0x40_6400_1000 rows=64
data addr=0x40_6400_8000 rows=16
data addr=0x40_6400_c000 rows=16
data addr=0x40_8000_0000 rows=120
data addr=0x40_8100_0000 rows=120
parents addr=0x40_8400_0000 nodes=16 shape=random
data addr=0x40_8400_1000 rows=64
data addr=0x40_8400_8000 rows=16
data addr=0x40_8400_c000 rows=16
data addr=0x40_a000_0000 rows=120
data addr=0x40_a100_0000 rows=120
parents addr=0x40_a400_0000 nodes=16 shape=random
data addr=0x40_a400_1000 rows=64
data addr=0x40_a400_8000 rows=16
data addr=0x40_a400_c000 rows=16
data addr=0x40_c000_0000 rows=120
data addr=0x40_c100_0000 rows=120
parents addr=0x40_c400_0000 nodes=16 shape=random
data addr=0x40_c400_1000 rows=64
data addr=0x40_c400_8000 rows=16
data addr=0x40_c400_c000 rows=16

# Parents of 120 tokens, each forked once
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=120 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=30 new=31 expect=OK
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=120 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
FORK seq=40 new=41 expect=OK
SEQ_NEW ten=5 seq=50
APPEND seq=50 tok=120 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=50 new=51 expect=OK
SEQ_NEW ten=6 seq=60
APPEND seq=60 tok=120 k=0x40_8000_0000 v=0x40_8100_0000 expect=OK
FORK seq=60 new=61 expect=OK
SEQ_NEW ten=7 seq=70
APPEND seq=70 tok=120 k=0x40_a000_0000 v=0x40_a100_0000 expect=OK
FORK seq=70 new=71 expect=OK
SEQ_NEW ten=8 seq=80
APPEND seq=80 tok=120 k=0x40_c000_0000 v=0x40_c100_0000 expect=OK
FORK seq=80 new=81 expect=OK
wait

# Six TREEs on the children at once, each with FREEs of its parent and child behind it. The
# first spill write, a prefix read and a draft-row or output write fail among them.
counters mark
error write range=0x40_0200_0000..0x40_0210_0000 count=1
error read range=0x44_0000_0000..0x44_0040_0000 count=40 beat=middle
error write range=0x44_0000_0000..0x44_0040_0000 count=6 resp=decerr
TREE seq=31 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2401_0000
FREE seq=30 expect=OK
FREE seq=31 expect=OK
TREE seq=41 nodes=16 grp=4 par=0x40_4400_0000 q=0x40_4400_1000 kn=0x40_4400_8000 vn=0x40_4400_c000 out=0x40_4401_0000
FREE seq=40 expect=OK
FREE seq=41 expect=OK
TREE seq=51 nodes=16 grp=4 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6401_0000
FREE seq=50 expect=OK
FREE seq=51 expect=OK
TREE seq=61 nodes=16 grp=4 par=0x40_8400_0000 q=0x40_8400_1000 kn=0x40_8400_8000 vn=0x40_8400_c000 out=0x40_8401_0000
FREE seq=60 expect=OK
FREE seq=61 expect=OK
TREE seq=71 nodes=16 grp=4 par=0x40_a400_0000 q=0x40_a400_1000 kn=0x40_a400_8000 vn=0x40_a400_c000 out=0x40_a401_0000
FREE seq=70 expect=OK
FREE seq=71 expect=OK
TREE seq=81 nodes=16 grp=4 par=0x40_c400_0000 q=0x40_c400_1000 kn=0x40_c400_8000 vn=0x40_c400_c000 out=0x40_c401_0000
FREE seq=80 expect=OK
FREE seq=81 expect=OK
wait
error clear
counters expect spills=moved
reg read USED ten=3 expect=0
reg read USED ten=4 expect=0
reg read USED ten=5 expect=0
reg read USED ten=6 expect=0
reg read USED ten=7 expect=0
reg read USED ten=8 expect=0
check
