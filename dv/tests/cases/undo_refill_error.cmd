# An APPEND fails late, after TREE jobs of other tenants have evicted the first line of its table,
# while every read of that table fails. Its undo must release every page it took.
seed 71
mem read=20..60 write=20..60

# Line 0 of every table below falls into the cache set of line 0 of sequence 5
data addr=0x40_4000_0000 rows=64
data addr=0x40_4008_0000 rows=64
parents addr=0x40_4010_0000 nodes=8 shape=random
data addr=0x40_4010_1000 rows=8
data addr=0x40_4010_8000 rows=8
data addr=0x40_4010_c000 rows=8
SEQ_NEW ten=4 seq=69
APPEND seq=69 tok=64 k=0x40_4000_0000 v=0x40_4008_0000
data addr=0x40_6000_0000 rows=64
data addr=0x40_6008_0000 rows=64
parents addr=0x40_6010_0000 nodes=8 shape=random
data addr=0x40_6010_1000 rows=8
data addr=0x40_6010_8000 rows=8
data addr=0x40_6010_c000 rows=8
SEQ_NEW ten=5 seq=133
APPEND seq=133 tok=64 k=0x40_6000_0000 v=0x40_6008_0000
data addr=0x40_8000_0000 rows=64
data addr=0x40_8008_0000 rows=64
parents addr=0x40_8010_0000 nodes=8 shape=random
data addr=0x40_8010_1000 rows=8
data addr=0x40_8010_8000 rows=8
data addr=0x40_8010_c000 rows=8
SEQ_NEW ten=6 seq=197
APPEND seq=197 tok=64 k=0x40_8000_0000 v=0x40_8008_0000
data addr=0x40_a000_0000 rows=64
data addr=0x40_a008_0000 rows=64
parents addr=0x40_a010_0000 nodes=8 shape=random
data addr=0x40_a010_1000 rows=8
data addr=0x40_a010_8000 rows=8
data addr=0x40_a010_c000 rows=8
SEQ_NEW ten=7 seq=261
APPEND seq=261 tok=64 k=0x40_a000_0000 v=0x40_a008_0000
data addr=0x40_c000_0000 rows=64
data addr=0x40_c008_0000 rows=64
parents addr=0x40_c010_0000 nodes=8 shape=random
data addr=0x40_c010_1000 rows=8
data addr=0x40_c010_8000 rows=8
data addr=0x40_c010_c000 rows=8
SEQ_NEW ten=8 seq=325
APPEND seq=325 tok=64 k=0x40_c000_0000 v=0x40_c008_0000
data addr=0x40_e000_0000 rows=64
data addr=0x40_e008_0000 rows=64
parents addr=0x40_e010_0000 nodes=8 shape=random
data addr=0x40_e010_1000 rows=8
data addr=0x40_e010_8000 rows=8
data addr=0x40_e010_c000 rows=8
SEQ_NEW ten=9 seq=389
APPEND seq=389 tok=64 k=0x40_e000_0000 v=0x40_e008_0000
data addr=0x41_0000_0000 rows=64
data addr=0x41_0008_0000 rows=64
parents addr=0x41_0010_0000 nodes=8 shape=random
data addr=0x41_0010_1000 rows=8
data addr=0x41_0010_8000 rows=8
data addr=0x41_0010_c000 rows=8
SEQ_NEW ten=10 seq=453
APPEND seq=453 tok=64 k=0x41_0000_0000 v=0x41_0008_0000
wait
data addr=0x40_2000_0000 rows=2048
data addr=0x40_2800_0000 rows=2048
SEQ_NEW ten=3 seq=5 bt=0x40_0020_0000
APPEND seq=5 tok=32 k=0x40_2000_0000 v=0x40_2800_0000
wait

# Every table read of sequence 5 fails, and so does source row 1,900 of its next APPEND
error read range=0x40_0020_0000..0x40_0020_1000 resp=slverr
error read range=0x40_2007_8c00..0x40_2007_8d00 resp=slverr
APPEND seq=5 tok=2000 k=0x40_2000_2000 v=0x40_2800_2000 expect=AXI_ERROR
wait cycles=6000

# Seven TREE jobs read and write line 0 of their tables
TREE seq=69 nodes=8 grp=1 par=0x40_4010_0000 q=0x40_4010_1000 kn=0x40_4010_8000 vn=0x40_4010_c000 out=0x40_4012_0000 expect=OK
TREE seq=133 nodes=8 grp=1 par=0x40_6010_0000 q=0x40_6010_1000 kn=0x40_6010_8000 vn=0x40_6010_c000 out=0x40_6012_0000 expect=OK
TREE seq=197 nodes=8 grp=1 par=0x40_8010_0000 q=0x40_8010_1000 kn=0x40_8010_8000 vn=0x40_8010_c000 out=0x40_8012_0000 expect=OK
TREE seq=261 nodes=8 grp=1 par=0x40_a010_0000 q=0x40_a010_1000 kn=0x40_a010_8000 vn=0x40_a010_c000 out=0x40_a012_0000 expect=OK
TREE seq=325 nodes=8 grp=1 par=0x40_c010_0000 q=0x40_c010_1000 kn=0x40_c010_8000 vn=0x40_c010_c000 out=0x40_c012_0000 expect=OK
TREE seq=389 nodes=8 grp=1 par=0x40_e010_0000 q=0x40_e010_1000 kn=0x40_e010_8000 vn=0x40_e010_c000 out=0x40_e012_0000 expect=OK
TREE seq=453 nodes=8 grp=1 par=0x41_0010_0000 q=0x41_0010_1000 kn=0x41_0010_8000 vn=0x41_0010_c000 out=0x41_0012_0000 expect=OK
wait
error clear
check

# The sequence still works
APPEND seq=5 tok=20 k=0x40_2000_2000 v=0x40_2800_2000 expect=OK
ACCEPT seq=69 path=0
ACCEPT seq=133 path=0
ACCEPT seq=197 path=0
ACCEPT seq=261 path=0
ACCEPT seq=325 path=0
ACCEPT seq=389 path=0
ACCEPT seq=453 path=0
wait
FREE seq=5 expect=OK
FREE seq=69
FREE seq=133
FREE seq=197
FREE seq=261
FREE seq=325
FREE seq=389
FREE seq=453
wait
check
