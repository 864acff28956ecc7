# Serving step of the requirements, as written
seed 11
mem read=20..60 write=10..40 rstall=5

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 list=-1,0,0,1,1,2,2,2,3,4,5,7,7,8,9,10,11,11,12,13,14,15,16
data addr=0x40_3001_0000 rows=46
data addr=0x40_3002_0000 rows=23
data addr=0x40_3003_0000 rows=23

SEQ_NEW ten=3 seq=17 bt=0x40_0010_0000
APPEND  seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK    seq=17 new=18
TREE    seq=18 nodes=23 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 grp=2
ACCEPT  seq=18 path=0,2,7,11
FREE    seq=17
