# TREE shapes over a prefix of 1,000 tokens
seed 32
mem read=20..200 write=20..100 rstall=10 arstall=10 wstall=10

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2800_0000 rows=1000

# Prefix of 1000 tokens
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=1000 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_3000_0000 nodes=64 shape=chain
data addr=0x40_3000_1000 rows=64
data addr=0x40_3000_8000 rows=64
data addr=0x40_3000_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3010_0000 nodes=64 shape=star
data addr=0x40_3010_1000 rows=64
data addr=0x40_3010_8000 rows=64
data addr=0x40_3010_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3010_0000 q=0x40_3010_1000 kn=0x40_3010_8000 vn=0x40_3010_c000 out=0x40_3012_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3020_0000 nodes=23 shape=random
data addr=0x40_3020_1000 rows=46
data addr=0x40_3020_8000 rows=23
data addr=0x40_3020_c000 rows=23
TREE seq=30 nodes=23 par=0x40_3020_0000 q=0x40_3020_1000 kn=0x40_3020_8000 vn=0x40_3020_c000 out=0x40_3022_0000 grp=2
ACCEPT seq=30 path=
parents addr=0x40_3030_0000 nodes=16 shape=random
data addr=0x40_3030_1000 rows=64
data addr=0x40_3030_8000 rows=16
data addr=0x40_3030_c000 rows=16
TREE seq=30 nodes=16 par=0x40_3030_0000 q=0x40_3030_1000 kn=0x40_3030_8000 vn=0x40_3030_c000 out=0x40_3032_0000 grp=4
ACCEPT seq=30 path=
parents addr=0x40_3040_0000 nodes=1 shape=chain
data addr=0x40_3040_1000 rows=1
data addr=0x40_3040_8000 rows=1
data addr=0x40_3040_c000 rows=1
TREE seq=30 nodes=1 par=0x40_3040_0000 q=0x40_3040_1000 kn=0x40_3040_8000 vn=0x40_3040_c000 out=0x40_3042_0000 grp=1
ACCEPT seq=30 path=

wait
check
