# Extreme finite BF16 inputs: query and key rows of one sign whose scores pass the largest FP32
# value and saturate, large value rows, and a scale that saturates the scaled score
seed 77
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=40 scale=3e18 sign=positive
data addr=0x40_2100_0000 rows=40 scale=1e30
data addr=0x40_2200_0000 rows=40
data addr=0x40_2300_0000 rows=40 scale=1e30
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=16 scale=3e18 sign=positive
data addr=0x40_3100_1000 rows=16 scale=3e18 sign=negative
data addr=0x40_3200_1000 rows=16
data addr=0x40_3000_8000 rows=8 scale=3e18 sign=positive
data addr=0x40_3000_c000 rows=8 scale=1e30

# A prefix of 20 large positive keys among 30 ordinary ones
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=15 k=0x40_2200_0000 v=0x40_2300_0000
APPEND seq=17 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=17 tok=15 k=0x40_2200_0f00 v=0x40_2300_0f00
FORK seq=17 new=18
FORK seq=17 new=19
FORK seq=17 new=20
wait

# Positive queries: every large key saturates to the largest score
TREE seq=17 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
# Negative queries: large keys saturate to the lowest score and the ordinary keys win
TREE seq=18 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3100_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3102_0000 expect=OK
# Ordinary queries over large keys: large finite scores of both signs
TREE seq=19 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3200_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3202_0000 expect=OK
wait

# Every visible key large and every query negative: all scores saturate to the lowest value
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
TREE seq=30 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3100_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3302_0000 expect=OK
wait

# A scale of 8 saturates the scaled scores too
scale bits=0x41000000
TREE seq=20 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3402_0000 expect=OK
wait
scale bits=0x3db504f3

# Ordinary work afterwards
ACCEPT seq=17 path=0,1
ACCEPT seq=18 path=
FREE seq=19
FREE seq=30
wait
check
