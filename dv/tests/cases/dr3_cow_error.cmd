# APPEND with copy-on-write, an error on a later row copy, and the sibling freed in between
seed 54
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=20
data addr=0x40_2100_0000 rows=20
data addr=0x40_2200_0000 rows=40
data addr=0x40_2300_0000 rows=40
data addr=0x40_2400_0000 rows=32
data addr=0x40_2500_0000 rows=32

parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3000_1000 rows=16
data addr=0x40_3000_8000 rows=8
data addr=0x40_3000_c000 rows=8

SEQ_NEW ten=3 seq=14
APPEND seq=14 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=14 new=15
wait

# The partial page is shared, so the APPEND copies it first
mem read=200..300 write=100..200
error read range=0x40_2200_0000..0x40_2200_2800 count=2 resp=decerr
APPEND seq=14 tok=40 k=0x40_2200_0000 v=0x40_2300_0000 expect=AXI_ERROR
FREE seq=15 expect=OK
SEQ_NEW ten=3 seq=16
APPEND seq=16 tok=32 k=0x40_2400_0000 v=0x40_2500_0000 expect=OK
wait
error clear
check

# The failed sequence keeps its rows and length
mem read=5..20 write=5..20
TREE seq=14 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
ACCEPT seq=14 path=0
wait
reg read USED ten=3 expect=model
