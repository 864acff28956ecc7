# FREE then FORK naming the same table slot while the write-backs are still outstanding
seed 63
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=600
data addr=0x40_2100_0000 rows=600
parents addr=0x40_3000_0000 nodes=12 shape=random
data addr=0x40_3000_1000 rows=24
data addr=0x40_3000_8000 rows=12
data addr=0x40_3000_c000 rows=12
SEQ_NEW ten=3 seq=90 bt=0x40_0011_0000
APPEND seq=90 tok=600 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=3 seq=91 bt=0x40_0012_0000
APPEND seq=91 tok=40 k=0x40_2000_0000 v=0x40_2100_0000
wait

# Slow write responses hold the FREE open; the FORK either fails or sees a clean slot
mem write=300..500
FREE seq=90 expect=OK
FORK seq=91 new=92 bt=0x40_0011_0000
wait

# After the FREE the slot is free for certain
FORK seq=91 new=93 bt=0x40_0011_0000
wait
mem write=5..30
TREE seq=93 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000
ACCEPT seq=93 path=0
wait
check
