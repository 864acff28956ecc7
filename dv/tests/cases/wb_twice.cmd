# Two write-backs of one table line open at once, which must land in order
seed 67
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=2048
data addr=0x40_2800_0000 rows=2048
parents addr=0x40_3800_0000 nodes=16 shape=random
data addr=0x40_3800_1000 rows=64
data addr=0x40_3800_8000 rows=16
data addr=0x40_3800_c000 rows=16

SEQ_NEW ten=3 seq=5
SEQ_NEW ten=3 seq=69
SEQ_NEW ten=3 seq=133
SEQ_NEW ten=3 seq=197
SEQ_NEW ten=3 seq=261
SEQ_NEW ten=3 seq=325
SEQ_NEW ten=3 seq=389
SEQ_NEW ten=3 seq=453
APPEND seq=5 tok=40 k=0x40_2000_0000 v=0x40_2800_0000
wait

# Evict line 0 of sequence 5 with slow, reordered write responses
mem write=300..500 reorder=on
APPEND seq=69 tok=20 k=0x40_2000_2800 v=0x40_2800_2800
APPEND seq=133 tok=20 k=0x40_2000_3c00 v=0x40_2800_3c00
APPEND seq=197 tok=20 k=0x40_2000_5000 v=0x40_2800_5000
APPEND seq=261 tok=20 k=0x40_2000_6400 v=0x40_2800_6400
APPEND seq=325 tok=20 k=0x40_2000_7800 v=0x40_2800_7800
APPEND seq=389 tok=20 k=0x40_2000_8c00 v=0x40_2800_8c00
APPEND seq=453 tok=20 k=0x40_2000_a000 v=0x40_2800_a000

# Dirty the line again within the write latency and evict it a second time
APPEND seq=5 tok=30 k=0x40_2000_b400 v=0x40_2800_b400
APPEND seq=69 tok=20 k=0x40_2000_d200 v=0x40_2800_d200
APPEND seq=133 tok=20 k=0x40_2000_e600 v=0x40_2800_e600
APPEND seq=197 tok=20 k=0x40_2000_fa00 v=0x40_2800_fa00
APPEND seq=261 tok=20 k=0x40_2001_0e00 v=0x40_2801_0e00
APPEND seq=325 tok=20 k=0x40_2001_2200 v=0x40_2801_2200
APPEND seq=389 tok=20 k=0x40_2001_3600 v=0x40_2801_3600
APPEND seq=453 tok=20 k=0x40_2001_4a00 v=0x40_2801_4a00
wait
check

mem write=5..20
TREE seq=5 nodes=16 grp=4 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000
ACCEPT seq=5 path=
wait
