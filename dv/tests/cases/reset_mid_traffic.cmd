# Resets in the middle of every kind of command, each followed by a full serving step
seed 58
mem read=50..300 write=50..200 rstall=10

data addr=0x40_2400_0000 rows=2000
data addr=0x40_2500_0000 rows=2000
parents addr=0x40_3800_0000 nodes=64 shape=random
data addr=0x40_3800_1000 rows=64
data addr=0x40_3800_8000 rows=64
data addr=0x40_3800_c000 rows=64

# Reset during an APPEND
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=2000 k=0x40_2400_0000 v=0x40_2500_0000
wait cycles=3000
reset cycles=3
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
wait
check

# Reset during a TREE
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=500 k=0x40_2400_0000 v=0x40_2500_0000
wait
TREE seq=17 nodes=64 grp=1 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000
wait cycles=2500
reset cycles=3
data addr=0x40_2010_0000 rows=37
data addr=0x40_2110_0000 rows=37
parents addr=0x40_3010_0000 nodes=23 shape=random
data addr=0x40_3010_1000 rows=46
data addr=0x40_3010_8000 rows=23
data addr=0x40_3010_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2010_0000 v=0x40_2110_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3010_0000 q=0x40_3010_1000 kn=0x40_3010_8000 vn=0x40_3010_c000 out=0x40_3012_0000
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
wait
check

# Reset during a FORK and a FREE
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=2000 k=0x40_2400_0000 v=0x40_2500_0000
wait
FORK seq=17 new=18
FREE seq=17
wait cycles=40
reset cycles=3
data addr=0x40_2020_0000 rows=37
data addr=0x40_2120_0000 rows=37
parents addr=0x40_3020_0000 nodes=23 shape=random
data addr=0x40_3020_1000 rows=46
data addr=0x40_3020_8000 rows=23
data addr=0x40_3020_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2020_0000 v=0x40_2120_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3020_0000 q=0x40_3020_1000 kn=0x40_3020_8000 vn=0x40_3020_c000 out=0x40_3022_0000
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
wait
check

# Reset during an ACCEPT
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=100 k=0x40_2400_0000 v=0x40_2500_0000
TREE seq=17 nodes=64 grp=1 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000
wait
ACCEPT seq=17 path=0,1,2,3,4,5,6,7,8,9,10
wait cycles=30
reset cycles=3
data addr=0x40_2030_0000 rows=37
data addr=0x40_2130_0000 rows=37
parents addr=0x40_3030_0000 nodes=23 shape=random
data addr=0x40_3030_1000 rows=46
data addr=0x40_3030_8000 rows=23
data addr=0x40_3030_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2030_0000 v=0x40_2130_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3030_0000 q=0x40_3030_1000 kn=0x40_3030_8000 vn=0x40_3030_c000 out=0x40_3032_0000
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
wait
check

# Reset during register traffic and doorbells
SEQ_NEW ten=3 seq=17
SEQ_NEW ten=4 seq=30
SEQ_NEW ten=5 seq=40
wait cycles=2
reset cycles=3
data addr=0x40_2040_0000 rows=37
data addr=0x40_2140_0000 rows=37
parents addr=0x40_3040_0000 nodes=23 shape=random
data addr=0x40_3040_1000 rows=46
data addr=0x40_3040_8000 rows=23
data addr=0x40_3040_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2040_0000 v=0x40_2140_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3040_0000 q=0x40_3040_1000 kn=0x40_3040_8000 vn=0x40_3040_c000 out=0x40_3042_0000
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
wait
check
