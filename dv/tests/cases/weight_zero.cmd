# Weight 0 and other refused register writes
seed 44
mem read=5..20 write=5..20

reg write WEIGHT ten=2 value=0 resp=slverr
reg read WEIGHT ten=2 expect=1
reg write WEIGHT ten=2 value=4
reg read WEIGHT ten=2 expect=4
reg write WEIGHT ten=2 value=0x100 resp=slverr
reg read WEIGHT ten=2 expect=4
reg write WEIGHT ten=2 value=0 resp=slverr
reg read WEIGHT ten=2 expect=4
reg read ID expect=0x59445341
reg read VERSION expect=0x00010000

# The tenant still runs a tree at its weight
data addr=0x42_0000_0000 rows=40
data addr=0x42_0100_0000 rows=40
parents addr=0x42_1000_0000 nodes=12 shape=random
data addr=0x42_1001_0000 rows=12
data addr=0x42_1002_0000 rows=12
data addr=0x42_1003_0000 rows=12
SEQ_NEW ten=2 seq=5
APPEND seq=5 tok=40 k=0x42_0000_0000 v=0x42_0100_0000
TREE seq=5 nodes=12 par=0x42_1000_0000 q=0x42_1001_0000 kn=0x42_1002_0000 vn=0x42_1003_0000 out=0x42_1004_0000 expect=OK
wait
