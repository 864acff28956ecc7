# Read-beat share of a 64-row tree over an 8,192-token prefix, 300 to 700 cycles of latency, whole bursts as they become due, 10% R stalls
seed 60
mem read=10..40 write=10..40

data addr=0x40_2000_0000 rows=8192
data addr=0x40_2800_0000 rows=8192
parents addr=0x40_3800_0000 nodes=64 shape=random
data addr=0x40_3800_1000 rows=64
data addr=0x40_3800_8000 rows=64
data addr=0x40_3800_c000 rows=64
SEQ_NEW ten=3 seq=1
APPEND seq=1 tok=8192 k=0x40_2000_0000 v=0x40_2800_0000
wait

mem read=300..700 write=300..700 rstall=10 interleave=off rorder=ready
measure min_read_share=85
TREE seq=1 nodes=64 grp=1 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000 expect=OK
wait
