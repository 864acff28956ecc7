# Start of a newly backlogged tenant at 500-cycle latency, alone and with four contexts busy
seed 71
mem read=10..40 write=10..40

# Four 64-row jobs over 1,024-token prefixes, one per context
data addr=0x4020000000 rows=1024
data addr=0x4021000000 rows=1024
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=83
APPEND seq=83 tok=1024 k=0x4020000000 v=0x4021000000
data addr=0x4040000000 rows=1024
data addr=0x4041000000 rows=1024
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=84
APPEND seq=84 tok=1024 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=1024
data addr=0x4061000000 rows=1024
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=85
APPEND seq=85 tok=1024 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=1024
data addr=0x4081000000 rows=1024
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=86
APPEND seq=86 tok=1024 k=0x4080000000 v=0x4081000000

# One-node jobs with an empty prefix, whose single array cycle is their first
parents addr=0x40b0000000 list=-1
data addr=0x40b0001000 rows=1
data addr=0x40b0008000 rows=1
data addr=0x40b000c000 rows=1
SEQ_NEW ten=7 seq=87
parents addr=0x40d0000000 list=-1
data addr=0x40d0001000 rows=1
data addr=0x40d0008000 rows=1
data addr=0x40d000c000 rows=1
SEQ_NEW ten=8 seq=88
wait

# Tenant 8 alone: ARRAY_CYCLES must read 1 by 2,500 cycles after its doorbell
mem read=500..500 write=500..500
TREE seq=88 nodes=1 grp=1 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000 expect=OK
wait cycles=2500
reg read ARRAY_CYCLES ten=8 expect=1
wait

# Four tenants fill the contexts and stream
TREE seq=83 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000 expect=OK
TREE seq=84 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000 expect=OK
TREE seq=85 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000 expect=OK
TREE seq=86 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000 expect=OK
wait cycles=8000
expect pending=1 ten=3
expect pending=1 ten=6

# Tenant 7 arrives with every context busy and must start within 2,500 cycles as well
TREE seq=87 nodes=1 grp=1 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000 expect=OK
wait cycles=2500
reg read ARRAY_CYCLES ten=7 expect=1
wait
check
