# Serving steps of eight tenants at once
seed 55
mem read=20..120 write=20..80 rstall=10 arstall=10 wstall=10
lite stall=25

data addr=0x41_c000_0000 rows=37
data addr=0x41_c100_0000 rows=37
parents addr=0x41_d000_0000 nodes=23 shape=random
data addr=0x41_d000_1000 rows=46
data addr=0x41_d000_8000 rows=23
data addr=0x41_d000_c000 rows=23
SEQ_NEW ten=0 seq=100
APPEND seq=100 tok=37 k=0x41_c000_0000 v=0x41_c100_0000
FORK seq=100 new=101
TREE seq=101 nodes=23 grp=2 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000
ACCEPT seq=101 path=0,2,7,11
FREE seq=100

data addr=0x41_e000_0000 rows=77
data addr=0x41_e100_0000 rows=77
parents addr=0x41_f000_0000 nodes=23 shape=random
data addr=0x41_f000_1000 rows=46
data addr=0x41_f000_8000 rows=23
data addr=0x41_f000_c000 rows=23
SEQ_NEW ten=1 seq=102
APPEND seq=102 tok=77 k=0x41_e000_0000 v=0x41_e100_0000
FORK seq=102 new=103
TREE seq=103 nodes=23 grp=2 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000
ACCEPT seq=103 path=0,2,7,11
FREE seq=102

data addr=0x42_0000_0000 rows=117
data addr=0x42_0100_0000 rows=117
parents addr=0x42_1000_0000 nodes=23 shape=random
data addr=0x42_1000_1000 rows=46
data addr=0x42_1000_8000 rows=23
data addr=0x42_1000_c000 rows=23
SEQ_NEW ten=2 seq=104
APPEND seq=104 tok=117 k=0x42_0000_0000 v=0x42_0100_0000
FORK seq=104 new=105
TREE seq=105 nodes=23 grp=2 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000
ACCEPT seq=105 path=0,2,7,11
FREE seq=104

data addr=0x40_2000_0000 rows=157
data addr=0x40_2100_0000 rows=157
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
SEQ_NEW ten=3 seq=106
APPEND seq=106 tok=157 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=106 new=107
TREE seq=107 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000
ACCEPT seq=107 path=0,2,7,11
FREE seq=106

data addr=0x40_4000_0000 rows=197
data addr=0x40_4100_0000 rows=197
parents addr=0x40_5000_0000 nodes=23 shape=random
data addr=0x40_5000_1000 rows=46
data addr=0x40_5000_8000 rows=23
data addr=0x40_5000_c000 rows=23
SEQ_NEW ten=4 seq=108
APPEND seq=108 tok=197 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=108 new=109
TREE seq=109 nodes=23 grp=2 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000
ACCEPT seq=109 path=0,2,7,11
FREE seq=108

data addr=0x40_6000_0000 rows=237
data addr=0x40_6100_0000 rows=237
parents addr=0x40_7000_0000 nodes=23 shape=random
data addr=0x40_7000_1000 rows=46
data addr=0x40_7000_8000 rows=23
data addr=0x40_7000_c000 rows=23
SEQ_NEW ten=5 seq=110
APPEND seq=110 tok=237 k=0x40_6000_0000 v=0x40_6100_0000
FORK seq=110 new=111
TREE seq=111 nodes=23 grp=2 par=0x40_7000_0000 q=0x40_7000_1000 kn=0x40_7000_8000 vn=0x40_7000_c000 out=0x40_7002_0000
ACCEPT seq=111 path=0,2,7,11
FREE seq=110

data addr=0x40_8000_0000 rows=277
data addr=0x40_8100_0000 rows=277
parents addr=0x40_9000_0000 nodes=23 shape=random
data addr=0x40_9000_1000 rows=46
data addr=0x40_9000_8000 rows=23
data addr=0x40_9000_c000 rows=23
SEQ_NEW ten=6 seq=112
APPEND seq=112 tok=277 k=0x40_8000_0000 v=0x40_8100_0000
FORK seq=112 new=113
TREE seq=113 nodes=23 grp=2 par=0x40_9000_0000 q=0x40_9000_1000 kn=0x40_9000_8000 vn=0x40_9000_c000 out=0x40_9002_0000
ACCEPT seq=113 path=0,2,7,11
FREE seq=112

data addr=0x40_a000_0000 rows=317
data addr=0x40_a100_0000 rows=317
parents addr=0x40_b000_0000 nodes=23 shape=random
data addr=0x40_b000_1000 rows=46
data addr=0x40_b000_8000 rows=23
data addr=0x40_b000_c000 rows=23
SEQ_NEW ten=7 seq=114
APPEND seq=114 tok=317 k=0x40_a000_0000 v=0x40_a100_0000
FORK seq=114 new=115
TREE seq=115 nodes=23 grp=2 par=0x40_b000_0000 q=0x40_b000_1000 kn=0x40_b000_8000 vn=0x40_b000_c000 out=0x40_b002_0000
ACCEPT seq=115 path=0,2,7,11
FREE seq=114

wait
check
