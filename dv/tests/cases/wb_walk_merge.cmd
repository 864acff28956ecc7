# A table walk merging a line whose write-back has left the buffer
seed 65
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=2048
data addr=0x40_2800_0000 rows=2048
parents addr=0x40_3800_0000 nodes=12 shape=random
data addr=0x40_3800_1000 rows=24
data addr=0x40_3800_8000 rows=12
data addr=0x40_3800_c000 rows=12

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

# Evict line 0 of sequence 5 with sequences of the same set, and fork it at once
mem write=100..200 read=400..500
APPEND seq=69 tok=20 k=0x40_2000_2800 v=0x40_2800_2800
APPEND seq=133 tok=20 k=0x40_2000_3c00 v=0x40_2800_3c00
APPEND seq=197 tok=20 k=0x40_2000_5000 v=0x40_2800_5000
APPEND seq=261 tok=20 k=0x40_2000_6400 v=0x40_2800_6400
APPEND seq=325 tok=20 k=0x40_2000_7800 v=0x40_2800_7800
APPEND seq=389 tok=20 k=0x40_2000_8c00 v=0x40_2800_8c00
APPEND seq=453 tok=20 k=0x40_2000_a000 v=0x40_2800_a000
FORK seq=5 new=6 expect=OK
wait

mem read=5..20 write=5..20
TREE seq=6 nodes=12 grp=2 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000
ACCEPT seq=6 path=0
wait
check
