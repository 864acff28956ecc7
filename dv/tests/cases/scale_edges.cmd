# SOFTMAX_SCALE at its edges: zeros of both signs, the smallest subnormal, the smallest normal,
# a negative scale and a large one, each read back and used by a TREE over one prefix. Every TREE
# takes 24 groups of prefix and 4 of draft tokens for 64 query rows, 1,792 array-busy cycles
seed 308
pool pages=256
mem read=10..80 write=10..80 rstall=5

data addr=0x40_2000_0000 rows=96
data addr=0x40_2100_0000 rows=96
parents addr=0x40_2400_0000 nodes=16 shape=random
data addr=0x40_2400_1000 rows=64
data addr=0x40_2400_8000 rows=16
data addr=0x40_2400_c000 rows=16

SEQ_NEW ten=3 seq=80
APPEND seq=80 tok=96 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# Scale positive zero
scale bits=0x0000_0000
reg read SOFTMAX_SCALE expect=0x0000_0000
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2401_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=1792

# Scale negative zero
scale bits=0x8000_0000
reg read SOFTMAX_SCALE expect=0x8000_0000
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2402_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=3584

# Scale smallest subnormal
scale bits=0x0000_0001
reg read SOFTMAX_SCALE expect=0x0000_0001
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2403_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=5376

# Scale smallest normal
scale bits=0x0080_0000
reg read SOFTMAX_SCALE expect=0x0080_0000
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2404_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=7168

# Scale negative 1/sqrt(128)
scale bits=0xBDB5_04F3
reg read SOFTMAX_SCALE expect=0xBDB5_04F3
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2405_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=8960

# Scale 16
scale bits=0x4180_0000
reg read SOFTMAX_SCALE expect=0x4180_0000
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2406_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=10752

# Scale the reset value again
scale bits=0x3DB5_04F3
reg read SOFTMAX_SCALE expect=0x3DB5_04F3
TREE seq=80 nodes=16 grp=4 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2407_0000 expect=OK
ACCEPT seq=80 path= expect=OK
wait
reg read ARRAY_CYCLES ten=3 expect=12544
check
