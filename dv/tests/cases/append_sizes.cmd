# APPEND of 1, 15, 16, 17, 37 and 300 tokens, alone and stacked on one sequence
seed 21
mem read=10..80 write=10..60 rstall=10 arstall=10 awstall=10 wstall=10

data addr=0x40_2000_0000 rows=300
data addr=0x40_2100_0000 rows=300
data addr=0x40_2200_0000 rows=386
data addr=0x40_2300_0000 rows=386

# Fresh sequences, one size each
SEQ_NEW ten=3 seq=1
APPEND  seq=1 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=2
APPEND  seq=2 tok=15 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=3
APPEND  seq=3 tok=16 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=4
APPEND  seq=4 tok=17 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=5
APPEND  seq=5 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=6
APPEND  seq=6 tok=300 k=0x40_2000_0000 v=0x40_2100_0000
wait
reg read USED ten=3 expect=model

# The same sizes stacked, so every APPEND starts inside a partial page
SEQ_NEW ten=3 seq=7
APPEND  seq=7 tok=1 k=0x40_2200_0000 v=0x40_2300_0000
APPEND  seq=7 tok=15 k=0x40_2200_0100 v=0x40_2300_0100
APPEND  seq=7 tok=16 k=0x40_2200_1000 v=0x40_2300_1000
APPEND  seq=7 tok=17 k=0x40_2200_2000 v=0x40_2300_2000
APPEND  seq=7 tok=37 k=0x40_2200_3100 v=0x40_2300_3100
APPEND  seq=7 tok=300 k=0x40_2200_5600 v=0x40_2300_5600
wait
reg read USED ten=3 expect=model

# Read the stacked sequence back through attention
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=8
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8
TREE seq=7 nodes=8 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000
ACCEPT seq=7 path=
FREE seq=1
FREE seq=4
wait
check
