# TREE over a prefix of 8,192 tokens
seed 33
mem read=20..100 write=20..100 rstall=5

data addr=0x40_2000_0000 rows=8192
data addr=0x40_2800_0000 rows=8192

# Prefix of 8192 tokens
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=8192 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_3000_0000 nodes=64 shape=random
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=64
data addr=0x40_3000_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3010_0000 nodes=16 shape=random
data addr=0x40_3010_1000 rows=64
data addr=0x40_3010_8000 rows=16
data addr=0x40_3010_c000 rows=16
TREE seq=30 nodes=16 par=0x40_3010_0000 q=0x40_3010_1000 kn=0x40_3010_8000 vn=0x40_3010_c000 out=0x40_3012_0000 grp=4
ACCEPT seq=30 path=

wait
check
