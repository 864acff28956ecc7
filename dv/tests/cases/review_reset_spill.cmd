# Reset while spills and fills are in flight, then the same work again
seed 75
mem read=10..40 write=10..40
data addr=0x4020000000 rows=384
data addr=0x4021000000 rows=384
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=133
APPEND seq=133 tok=384 k=0x4020000000 v=0x4021000000
data addr=0x4040000000 rows=384
data addr=0x4041000000 rows=384
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=134
APPEND seq=134 tok=384 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=384
data addr=0x4061000000 rows=384
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=135
APPEND seq=135 tok=384 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=384
data addr=0x4081000000 rows=384
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=136
APPEND seq=136 tok=384 k=0x4080000000 v=0x4081000000
data addr=0x40a0000000 rows=384
data addr=0x40a1000000 rows=384
parents addr=0x40b0000000 nodes=16 shape=random
data addr=0x40b0001000 rows=64
data addr=0x40b0008000 rows=16
data addr=0x40b000c000 rows=16
SEQ_NEW ten=7 seq=137
APPEND seq=137 tok=384 k=0x40a0000000 v=0x40a1000000
data addr=0x40c0000000 rows=384
data addr=0x40c1000000 rows=384
parents addr=0x40d0000000 nodes=16 shape=random
data addr=0x40d0001000 rows=64
data addr=0x40d0008000 rows=16
data addr=0x40d000c000 rows=16
SEQ_NEW ten=8 seq=138
APPEND seq=138 tok=384 k=0x40c0000000 v=0x40c1000000
wait

mem read=300..500 write=300..500
TREE seq=133 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000
TREE seq=134 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000
TREE seq=135 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000
TREE seq=136 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000
TREE seq=137 nodes=16 grp=4 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000
TREE seq=138 nodes=16 grp=4 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000
wait cycles=9000
reset cycles=6
reg read SPILL_COUNT expect=0
reg read FILL_COUNT expect=0
mem read=10..40 write=10..40
data addr=0x4020000000 rows=200
data addr=0x4021000000 rows=200
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=133
APPEND seq=133 tok=200 k=0x4020000000 v=0x4021000000
data addr=0x4040000000 rows=200
data addr=0x4041000000 rows=200
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=134
APPEND seq=134 tok=200 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=200
data addr=0x4061000000 rows=200
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=135
APPEND seq=135 tok=200 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=200
data addr=0x4081000000 rows=200
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=136
APPEND seq=136 tok=200 k=0x4080000000 v=0x4081000000
data addr=0x40a0000000 rows=200
data addr=0x40a1000000 rows=200
parents addr=0x40b0000000 nodes=16 shape=random
data addr=0x40b0001000 rows=64
data addr=0x40b0008000 rows=16
data addr=0x40b000c000 rows=16
SEQ_NEW ten=7 seq=137
APPEND seq=137 tok=200 k=0x40a0000000 v=0x40a1000000
data addr=0x40c0000000 rows=200
data addr=0x40c1000000 rows=200
parents addr=0x40d0000000 nodes=16 shape=random
data addr=0x40d0001000 rows=64
data addr=0x40d0008000 rows=16
data addr=0x40d000c000 rows=16
SEQ_NEW ten=8 seq=138
APPEND seq=138 tok=200 k=0x40c0000000 v=0x40c1000000
wait
mem read=200..300 write=200..300
TREE seq=133 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000 expect=OK
TREE seq=134 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000 expect=OK
TREE seq=135 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000 expect=OK
TREE seq=136 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000 expect=OK
TREE seq=137 nodes=16 grp=4 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000 expect=OK
TREE seq=138 nodes=16 grp=4 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000 expect=OK
wait
check
