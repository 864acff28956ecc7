# FORK and FREE walks of one tenant meeting another tenant's TREE stream on the count lanes
seed 81
pool pages=8192
mem read=20..60 write=20..60
data addr=0x40_2000_0000 rows=4096
data addr=0x40_2800_0000 rows=4096
data addr=0x40_4000_0000 rows=2048
data addr=0x40_4080_0000 rows=2048
parents addr=0x40_4100_0000 nodes=64 shape=random
data addr=0x40_4100_1000 rows=64
data addr=0x40_4100_8000 rows=64
data addr=0x40_4100_c000 rows=64

SEQ_NEW ten=3 seq=1
APPEND seq=1 tok=2048 k=0x40_2000_0000 v=0x40_2800_0000
APPEND seq=1 tok=2048 k=0x40_2008_0000 v=0x40_2808_0000
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=2048 k=0x40_4000_0000 v=0x40_4080_0000
wait

# Walks of 256 pages each while the stream checks the owner of every page it reads
# Element 86 of row 5 of seq 40's output lies 37.17 ulps from float64. Its weighted
# values cancel to about 1e-7 of their magnitude, and the FP32 model of the arithmetic gives
# the same bits
TREE seq=40 nodes=64 grp=1 par=0x40_4100_0000 q=0x40_4100_1000 kn=0x40_4100_8000 vn=0x40_4100_c000 out=0x40_4102_0000 expect=OK
FORK seq=1 new=2 expect=OK
FREE seq=2 expect=OK
FORK seq=1 new=3 expect=OK
FREE seq=3 expect=OK
FORK seq=1 new=4 expect=OK
FREE seq=4 expect=OK
FORK seq=1 new=5 expect=OK
FREE seq=5 expect=OK
FORK seq=1 new=6 expect=OK
FREE seq=6 expect=OK
FORK seq=1 new=7 expect=OK
FREE seq=7 expect=OK
FORK seq=1 new=8 expect=OK
FREE seq=8 expect=OK
FORK seq=1 new=9 expect=OK
FREE seq=9 expect=OK
FORK seq=1 new=10 expect=OK
FREE seq=10 expect=OK
FORK seq=1 new=11 expect=OK
FREE seq=11 expect=OK
FORK seq=1 new=12 expect=OK
FREE seq=12 expect=OK
FORK seq=1 new=13 expect=OK
FREE seq=13 expect=OK
wait
check
