# FORK while the parent's copy-on-write is still in flight
seed 64
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=10 shape=random
data addr=0x40_3001_0000 rows=10
data addr=0x40_3002_0000 rows=10
data addr=0x40_3003_0000 rows=10

SEQ_NEW ten=3 seq=8
APPEND seq=8 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=8 new=9
wait

# The APPEND copies the shared partial page, and the FORK of the same parent follows at once
mem read=200..400 write=200..400
APPEND seq=8 tok=5 k=0x40_2000_1400 v=0x40_2100_1400 expect=OK
FORK seq=8 new=10 expect=OK
APPEND seq=9 tok=3 k=0x40_2000_1900 v=0x40_2100_1900 expect=OK
APPEND seq=10 tok=2 k=0x40_2000_1c00 v=0x40_2100_1c00 expect=OK
wait
check

# The child holds the parent's rows as of the FORK
mem read=5..20 write=5..20
TREE seq=10 nodes=10 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
ACCEPT seq=10 path=
FREE seq=8
FREE seq=9
wait
reg read USED ten=3 expect=model
