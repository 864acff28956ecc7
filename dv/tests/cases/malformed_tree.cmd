# MALFORMED_TREE for each rule, with nothing changed afterwards
seed 43
mem read=5..50 write=5..50 rstall=5

data addr=0x40_2000_0000 rows=20
data addr=0x40_2100_0000 rows=20
data addr=0x40_3001_0000 rows=8
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8

SEQ_NEW ten=3 seq=60
APPEND  seq=60 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
wait

# Node 0 is not the root
parents addr=0x40_3000_0000 list=0,0,1
TREE seq=60 nodes=3 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
# A parent equal to its node
parents addr=0x40_3000_0040 list=-1,1,1
TREE seq=60 nodes=3 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
# A parent after its node
parents addr=0x40_3000_0080 list=-1,0,3,1
TREE seq=60 nodes=4 par=0x40_3000_0080 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
# Two roots
parents addr=0x40_3000_00c0 list=-1,0,-1,1
TREE seq=60 nodes=4 par=0x40_3000_00c0 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
# A negative parent other than -1
parents addr=0x40_3000_0100 list=-1,0,-2
TREE seq=60 nodes=3 par=0x40_3000_0100 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
# A parent far beyond the tree
parents addr=0x40_3000_0140 list=-1,0,100
TREE seq=60 nodes=3 par=0x40_3000_0140 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
wait
reg read USED ten=3 expect=model

# A malformed tree on a shared partial page may keep its copy
FORK seq=60 new=61
TREE seq=61 nodes=3 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
wait
check

# The sequences still take a good tree
parents addr=0x40_3000_0180 list=-1,0,0,1,1,2,2,3
TREE seq=60 nodes=8 par=0x40_3000_0180 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
TREE seq=61 nodes=8 par=0x40_3000_0180 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3005_0000 expect=OK
ACCEPT seq=60 path=0,1,3
ACCEPT seq=61 path=0,2,5
wait
