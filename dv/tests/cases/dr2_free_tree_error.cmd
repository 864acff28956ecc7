# FREE of a READING TREE, then an error on a later prefix read
seed 52
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=1000
data addr=0x40_2100_0000 rows=1000
parents addr=0x40_3000_0000 nodes=20 shape=random
data addr=0x40_3000_1000 rows=20
data addr=0x40_3000_8000 rows=20
data addr=0x40_3000_c000 rows=20

SEQ_NEW ten=3 seq=12
APPEND seq=12 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000
wait

mem read=400..500 rstall=10
TREE seq=12 nodes=20 grp=1 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=AXI_ERROR
wait cycles=6000
FREE seq=12 expect=OK
wait fetched ten=3
wait cycles=500

# The abort must not release the pages that FREE already owns
error read range=0x44_0000_0000..0x45_0000_0000 count=5
wait
error clear
reg read USED ten=3 expect=0
check

# The pool is whole: the same pages serve a new sequence
SEQ_NEW ten=3 seq=13
APPEND seq=13 tok=1000 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
