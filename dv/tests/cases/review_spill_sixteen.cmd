# Sixteen tenants at weights 1 to 4 with 64-row jobs on four contexts
seed 72
mem read=10..40 write=10..40
tenant 0 weight=1
tenant 1 weight=2
tenant 2 weight=3
tenant 3 weight=4
tenant 4 weight=1
tenant 5 weight=2
tenant 6 weight=3
tenant 7 weight=4
tenant 8 weight=1
tenant 9 weight=2
tenant 10 weight=3
tenant 11 weight=4
tenant 12 weight=1
tenant 13 weight=2
tenant 14 weight=3
tenant 15 weight=4

data addr=0x41c0000000 rows=160
data addr=0x41c1000000 rows=160
parents addr=0x41d0000000 nodes=16 shape=random
data addr=0x41d0001000 rows=64
data addr=0x41d0008000 rows=16
data addr=0x41d000c000 rows=16
SEQ_NEW ten=0 seq=100
APPEND seq=100 tok=160 k=0x41c0000000 v=0x41c1000000
data addr=0x41e0000000 rows=177
data addr=0x41e1000000 rows=177
parents addr=0x41f0000000 nodes=16 shape=random
data addr=0x41f0001000 rows=64
data addr=0x41f0008000 rows=16
data addr=0x41f000c000 rows=16
SEQ_NEW ten=1 seq=101
APPEND seq=101 tok=177 k=0x41e0000000 v=0x41e1000000
data addr=0x4200000000 rows=194
data addr=0x4201000000 rows=194
parents addr=0x4210000000 nodes=16 shape=random
data addr=0x4210001000 rows=64
data addr=0x4210008000 rows=16
data addr=0x421000c000 rows=16
SEQ_NEW ten=2 seq=102
APPEND seq=102 tok=194 k=0x4200000000 v=0x4201000000
data addr=0x4020000000 rows=208
data addr=0x4021000000 rows=208
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=103
APPEND seq=103 tok=208 k=0x4020000000 v=0x4021000000
data addr=0x4040000000 rows=225
data addr=0x4041000000 rows=225
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=104
APPEND seq=104 tok=225 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=242
data addr=0x4061000000 rows=242
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=105
APPEND seq=105 tok=242 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=256
data addr=0x4081000000 rows=256
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=106
APPEND seq=106 tok=256 k=0x4080000000 v=0x4081000000
data addr=0x40a0000000 rows=273
data addr=0x40a1000000 rows=273
parents addr=0x40b0000000 nodes=16 shape=random
data addr=0x40b0001000 rows=64
data addr=0x40b0008000 rows=16
data addr=0x40b000c000 rows=16
SEQ_NEW ten=7 seq=107
APPEND seq=107 tok=273 k=0x40a0000000 v=0x40a1000000
data addr=0x40c0000000 rows=290
data addr=0x40c1000000 rows=290
parents addr=0x40d0000000 nodes=16 shape=random
data addr=0x40d0001000 rows=64
data addr=0x40d0008000 rows=16
data addr=0x40d000c000 rows=16
SEQ_NEW ten=8 seq=108
APPEND seq=108 tok=290 k=0x40c0000000 v=0x40c1000000
data addr=0x40e0000000 rows=304
data addr=0x40e1000000 rows=304
parents addr=0x40f0000000 nodes=16 shape=random
data addr=0x40f0001000 rows=64
data addr=0x40f0008000 rows=16
data addr=0x40f000c000 rows=16
SEQ_NEW ten=9 seq=109
APPEND seq=109 tok=304 k=0x40e0000000 v=0x40e1000000
data addr=0x4100000000 rows=321
data addr=0x4101000000 rows=321
parents addr=0x4110000000 nodes=16 shape=random
data addr=0x4110001000 rows=64
data addr=0x4110008000 rows=16
data addr=0x411000c000 rows=16
SEQ_NEW ten=10 seq=110
APPEND seq=110 tok=321 k=0x4100000000 v=0x4101000000
data addr=0x4120000000 rows=338
data addr=0x4121000000 rows=338
parents addr=0x4130000000 nodes=16 shape=random
data addr=0x4130001000 rows=64
data addr=0x4130008000 rows=16
data addr=0x413000c000 rows=16
SEQ_NEW ten=11 seq=111
APPEND seq=111 tok=338 k=0x4120000000 v=0x4121000000
data addr=0x4140000000 rows=352
data addr=0x4141000000 rows=352
parents addr=0x4150000000 nodes=16 shape=random
data addr=0x4150001000 rows=64
data addr=0x4150008000 rows=16
data addr=0x415000c000 rows=16
SEQ_NEW ten=12 seq=112
APPEND seq=112 tok=352 k=0x4140000000 v=0x4141000000
data addr=0x4160000000 rows=369
data addr=0x4161000000 rows=369
parents addr=0x4170000000 nodes=16 shape=random
data addr=0x4170001000 rows=64
data addr=0x4170008000 rows=16
data addr=0x417000c000 rows=16
SEQ_NEW ten=13 seq=113
APPEND seq=113 tok=369 k=0x4160000000 v=0x4161000000
data addr=0x4180000000 rows=386
data addr=0x4181000000 rows=386
parents addr=0x4190000000 nodes=16 shape=random
data addr=0x4190001000 rows=64
data addr=0x4190008000 rows=16
data addr=0x419000c000 rows=16
SEQ_NEW ten=14 seq=114
APPEND seq=114 tok=386 k=0x4180000000 v=0x4181000000
data addr=0x41a0000000 rows=400
data addr=0x41a1000000 rows=400
parents addr=0x41b0000000 nodes=16 shape=random
data addr=0x41b0001000 rows=64
data addr=0x41b0008000 rows=16
data addr=0x41b000c000 rows=16
SEQ_NEW ten=15 seq=115
APPEND seq=115 tok=400 k=0x41a0000000 v=0x41a1000000
wait

# Every job is spilled and filled many times, and every output is scored
mem read=200..400 write=100..300 rstall=10
TREE seq=100 nodes=16 grp=4 par=0x41d0000000 q=0x41d0001000 kn=0x41d0008000 vn=0x41d000c000 out=0x41d0020000 expect=OK
TREE seq=101 nodes=16 grp=4 par=0x41f0000000 q=0x41f0001000 kn=0x41f0008000 vn=0x41f000c000 out=0x41f0020000 expect=OK
TREE seq=102 nodes=16 grp=4 par=0x4210000000 q=0x4210001000 kn=0x4210008000 vn=0x421000c000 out=0x4210020000 expect=OK
TREE seq=103 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000 expect=OK
TREE seq=104 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000 expect=OK
TREE seq=105 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000 expect=OK
TREE seq=106 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000 expect=OK
TREE seq=107 nodes=16 grp=4 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000 expect=OK
TREE seq=108 nodes=16 grp=4 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000 expect=OK
TREE seq=109 nodes=16 grp=4 par=0x40f0000000 q=0x40f0001000 kn=0x40f0008000 vn=0x40f000c000 out=0x40f0020000 expect=OK
TREE seq=110 nodes=16 grp=4 par=0x4110000000 q=0x4110001000 kn=0x4110008000 vn=0x411000c000 out=0x4110020000 expect=OK
TREE seq=111 nodes=16 grp=4 par=0x4130000000 q=0x4130001000 kn=0x4130008000 vn=0x413000c000 out=0x4130020000 expect=OK
TREE seq=112 nodes=16 grp=4 par=0x4150000000 q=0x4150001000 kn=0x4150008000 vn=0x415000c000 out=0x4150020000 expect=OK
TREE seq=113 nodes=16 grp=4 par=0x4170000000 q=0x4170001000 kn=0x4170008000 vn=0x417000c000 out=0x4170020000 expect=OK
TREE seq=114 nodes=16 grp=4 par=0x4190000000 q=0x4190001000 kn=0x4190008000 vn=0x419000c000 out=0x4190020000 expect=OK
TREE seq=115 nodes=16 grp=4 par=0x41b0000000 q=0x41b0001000 kn=0x41b0008000 vn=0x41b000c000 out=0x41b0020000 expect=OK
wait
check
