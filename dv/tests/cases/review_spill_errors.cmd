# Error responses on spill writes and fill reads of five of eight tenants
seed 73
mem read=10..40 write=10..40
data addr=0x4040000000 rows=512
data addr=0x4041000000 rows=512
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=114
APPEND seq=114 tok=512 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=512
data addr=0x4061000000 rows=512
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=115
APPEND seq=115 tok=512 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=512
data addr=0x4081000000 rows=512
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=116
APPEND seq=116 tok=512 k=0x4080000000 v=0x4081000000
data addr=0x40a0000000 rows=512
data addr=0x40a1000000 rows=512
parents addr=0x40b0000000 nodes=16 shape=random
data addr=0x40b0001000 rows=64
data addr=0x40b0008000 rows=16
data addr=0x40b000c000 rows=16
SEQ_NEW ten=7 seq=117
APPEND seq=117 tok=512 k=0x40a0000000 v=0x40a1000000
data addr=0x40c0000000 rows=512
data addr=0x40c1000000 rows=512
parents addr=0x40d0000000 nodes=16 shape=random
data addr=0x40d0001000 rows=64
data addr=0x40d0008000 rows=16
data addr=0x40d000c000 rows=16
SEQ_NEW ten=8 seq=118
APPEND seq=118 tok=512 k=0x40c0000000 v=0x40c1000000
data addr=0x4020000000 rows=1024
data addr=0x4021000000 rows=1024
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=113
APPEND seq=113 tok=1024 k=0x4020000000 v=0x4021000000
data addr=0x40e0000000 rows=1024
data addr=0x40e1000000 rows=1024
parents addr=0x40f0000000 nodes=16 shape=random
data addr=0x40f0001000 rows=64
data addr=0x40f0008000 rows=16
data addr=0x40f000c000 rows=16
SEQ_NEW ten=9 seq=119
APPEND seq=119 tok=1024 k=0x40e0000000 v=0x40e1000000
data addr=0x4100000000 rows=1024
data addr=0x4101000000 rows=1024
parents addr=0x4110000000 nodes=16 shape=random
data addr=0x4110001000 rows=64
data addr=0x4110008000 rows=16
data addr=0x411000c000 rows=16
SEQ_NEW ten=10 seq=120
APPEND seq=120 tok=1024 k=0x4100000000 v=0x4101000000
wait

# Tenant 4 fails on its first spill burst (statistics), tenant 5 on an accumulator burst,
# tenant 6 on its first save-area read and tenant 8 on the first query burst of a fill.
# Tenant 7's rule waits for a second read of par, which no fill makes, so its job ends with
# OK. Tenants 3, 9 and 10 have no error. Whether tenants 5 and 8 are spilled and filled depends
# on the victims that spills ahead choose, so the model decides their status from the burst that
# failed, if any.
error write range=0x4002040000..0x40020483ff count=1
error write range=0x4002050000..0x40020583ff count=3
error read range=0x4002060000..0x40020683ff count=1
error read range=0x40b0000000..0x40b000003f count=2
error read range=0x40d0001000..0x40d0004fff count=9
mem read=100..300 write=100..300
# The first four jobs take contexts 0 to 3, and the lowest context is the first victim
TREE seq=116 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000 expect=AXI_ERROR
TREE seq=118 nodes=16 grp=4 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000
TREE seq=114 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000 expect=AXI_ERROR
TREE seq=115 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000
TREE seq=117 nodes=16 grp=4 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000 expect=OK
TREE seq=113 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000 expect=OK
TREE seq=119 nodes=16 grp=4 par=0x40f0000000 q=0x40f0001000 kn=0x40f0008000 vn=0x40f000c000 out=0x40f0020000 expect=OK
TREE seq=120 nodes=16 grp=4 par=0x4110000000 q=0x4110001000 kn=0x4110008000 vn=0x411000c000 out=0x4110020000 expect=OK
wait
error clear
check
