# CACHE values with bit 7 set in every class register, then a serving step under them
seed 86
mem read=5..20 write=5..20

reg write ATTR_OPERAND value=0x000001f5
reg write ATTR_TABLE value=0x000002e6
reg write ATTR_SAVE value=0x000003d7
reg write ATTR_RING value=0x000005c1
reg write ATTR_CPL value=0x000006b2
reg read ATTR_OPERAND expect=0x000001f5
reg read ATTR_TABLE expect=0x000002e6
reg read ATTR_SAVE expect=0x000003d7
reg read ATTR_RING expect=0x000005c1
reg read ATTR_CPL expect=0x000006b2

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=16
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=8 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 grp=2 expect=OK
ACCEPT seq=18 path=0,1 expect=OK
FREE seq=17 expect=OK
wait
attr seen=OPERAND,TABLE,RING,CPL,URGENT
check
