# The same traffic with latency 1 to 500, R stalls and backpressure, changed mid-run
seed 57
mem read=1..500 write=1..500 rstall=30 arstall=30 awstall=30 wstall=30 interleave=on reorder=on
lite stall=25

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000
ACCEPT seq=18 path=0,2,7,11
FREE seq=17

data addr=0x40_4000_0000 rows=300
data addr=0x40_4100_0000 rows=300
parents addr=0x40_5000_0000 nodes=23 shape=random
data addr=0x40_5000_1000 rows=46
data addr=0x40_5000_8000 rows=23
data addr=0x40_5000_c000 rows=23
SEQ_NEW ten=4 seq=30
APPEND seq=30 tok=300 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=30 new=31
TREE seq=31 nodes=23 grp=2 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000
ACCEPT seq=31 path=0,2,7,11
FREE seq=30

mem read=400..500 write=1..50 rstall=50 arstall=0 awstall=60 wstall=60

data addr=0x40_6000_0000 rows=17
data addr=0x40_6100_0000 rows=17
parents addr=0x40_7000_0000 nodes=23 shape=random
data addr=0x40_7000_1000 rows=46
data addr=0x40_7000_8000 rows=23
data addr=0x40_7000_c000 rows=23
SEQ_NEW ten=5 seq=40
APPEND seq=40 tok=17 k=0x40_6000_0000 v=0x40_6100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
data addr=0x40_2200_0000 rows=600
data addr=0x40_2300_0000 rows=600
SEQ_NEW ten=3 seq=19
APPEND seq=19 tok=600 k=0x40_2200_0000 v=0x40_2300_0000
FORK seq=19 new=20
APPEND seq=20 tok=5 k=0x40_2200_0000 v=0x40_2300_0000
FREE seq=19
wait
check
