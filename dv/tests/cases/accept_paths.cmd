# ACCEPT of empty, single, partial and full paths, and a 64-deep chain across page boundaries
seed 48
mem read=10..60 write=10..60 rstall=5 wstall=5

data addr=0x40_2000_0000 rows=10
data addr=0x40_2100_0000 rows=10

SEQ_NEW ten=3 seq=70
APPEND seq=70 tok=10 k=0x40_2000_0000 v=0x40_2100_0000

# A 64-deep chain over positions 10 to 73, all accepted
parents addr=0x40_3000_0000 nodes=64 shape=chain
data addr=0x40_3001_0000 rows=64
data addr=0x40_3002_0000 rows=64
data addr=0x40_3003_0000 rows=64
TREE seq=70 nodes=64 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000
ACCEPT seq=70 path=0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31,32,33,34,35,36,37,38,39,40,41,42,43,44,45,46,47,48,49,50,51,52,53,54,55,56,57,58,59,60,61,62,63 expect=OK
wait
reg read USED ten=3 expect=model

# An empty path releases the draft rows only
parents addr=0x40_3010_0000 nodes=5 shape=star
data addr=0x40_3011_0000 rows=5
data addr=0x40_3012_0000 rows=5
data addr=0x40_3013_0000 rows=5
TREE seq=70 nodes=5 par=0x40_3010_0000 q=0x40_3011_0000 kn=0x40_3012_0000 vn=0x40_3013_0000 out=0x40_3014_0000
ACCEPT seq=70 path= expect=OK

# A path through a random tree
parents addr=0x40_3020_0000 nodes=23 shape=random
data addr=0x40_3021_0000 rows=46
data addr=0x40_3022_0000 rows=23
data addr=0x40_3023_0000 rows=23
TREE seq=70 nodes=23 grp=2 par=0x40_3020_0000 q=0x40_3021_0000 kn=0x40_3022_0000 vn=0x40_3023_0000 out=0x40_3024_0000
ACCEPT seq=70 path=0,2,7,11 expect=OK

# A single late node moves furthest
parents addr=0x40_3030_0000 nodes=30 shape=chain
data addr=0x40_3031_0000 rows=30
data addr=0x40_3032_0000 rows=30
data addr=0x40_3033_0000 rows=30
TREE seq=70 nodes=30 par=0x40_3030_0000 q=0x40_3031_0000 kn=0x40_3032_0000 vn=0x40_3033_0000 out=0x40_3034_0000
ACCEPT seq=70 path=29 expect=OK

# Every node of a tree
parents addr=0x40_3040_0000 nodes=20 shape=random
data addr=0x40_3041_0000 rows=20
data addr=0x40_3042_0000 rows=20
data addr=0x40_3043_0000 rows=20
TREE seq=70 nodes=20 par=0x40_3040_0000 q=0x40_3041_0000 kn=0x40_3042_0000 vn=0x40_3043_0000 out=0x40_3044_0000
ACCEPT seq=70 path=0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19 expect=OK

# ACCEPT with nothing pending
ACCEPT seq=70 path= expect=OK

# Read everything back through attention
parents addr=0x40_3050_0000 nodes=16 shape=random
data addr=0x40_3051_0000 rows=64
data addr=0x40_3052_0000 rows=16
data addr=0x40_3053_0000 rows=16
TREE seq=70 nodes=16 grp=4 par=0x40_3050_0000 q=0x40_3051_0000 kn=0x40_3052_0000 vn=0x40_3053_0000 out=0x40_3054_0000
wait
reg read USED ten=3 expect=model
