# A parent array that stops validating while its job is spilled, on a shared partial page
seed 76
parent reads=once
mem read=10..40 write=10..40
data addr=0x4020000000 rows=1000
data addr=0x4021000000 rows=1000
parents addr=0x4030000000 nodes=16 shape=random
data addr=0x4030001000 rows=64
data addr=0x4030008000 rows=16
data addr=0x403000c000 rows=16
SEQ_NEW ten=3 seq=140
APPEND seq=140 tok=1000 k=0x4020000000 v=0x4021000000
FORK seq=140 new=141
data addr=0x4040000000 rows=512
data addr=0x4041000000 rows=512
parents addr=0x4050000000 nodes=16 shape=random
data addr=0x4050001000 rows=64
data addr=0x4050008000 rows=16
data addr=0x405000c000 rows=16
SEQ_NEW ten=4 seq=144
APPEND seq=144 tok=512 k=0x4040000000 v=0x4041000000
data addr=0x4060000000 rows=512
data addr=0x4061000000 rows=512
parents addr=0x4070000000 nodes=16 shape=random
data addr=0x4070001000 rows=64
data addr=0x4070008000 rows=16
data addr=0x407000c000 rows=16
SEQ_NEW ten=5 seq=145
APPEND seq=145 tok=512 k=0x4060000000 v=0x4061000000
data addr=0x4080000000 rows=512
data addr=0x4081000000 rows=512
parents addr=0x4090000000 nodes=16 shape=random
data addr=0x4090001000 rows=64
data addr=0x4090008000 rows=16
data addr=0x409000c000 rows=16
SEQ_NEW ten=6 seq=146
APPEND seq=146 tok=512 k=0x4080000000 v=0x4081000000
data addr=0x40a0000000 rows=512
data addr=0x40a1000000 rows=512
parents addr=0x40b0000000 nodes=16 shape=random
data addr=0x40b0001000 rows=64
data addr=0x40b0008000 rows=16
data addr=0x40b000c000 rows=16
SEQ_NEW ten=7 seq=147
APPEND seq=147 tok=512 k=0x40a0000000 v=0x40a1000000
data addr=0x40c0000000 rows=512
data addr=0x40c1000000 rows=512
parents addr=0x40d0000000 nodes=16 shape=random
data addr=0x40d0001000 rows=64
data addr=0x40d0008000 rows=16
data addr=0x40d000c000 rows=16
SEQ_NEW ten=8 seq=148
APPEND seq=148 tok=512 k=0x40c0000000 v=0x40c1000000
wait

# The TREE on the fork copies the shared last page before its first spill
counters mark
mem read=200..300 write=200..300
TREE seq=141 nodes=16 grp=4 par=0x4030000000 q=0x4030001000 kn=0x4030008000 vn=0x403000c000 out=0x4030020000 expect=OK
TREE seq=144 nodes=16 grp=4 par=0x4050000000 q=0x4050001000 kn=0x4050008000 vn=0x405000c000 out=0x4050020000 expect=OK
TREE seq=145 nodes=16 grp=4 par=0x4070000000 q=0x4070001000 kn=0x4070008000 vn=0x407000c000 out=0x4070020000 expect=OK
TREE seq=146 nodes=16 grp=4 par=0x4090000000 q=0x4090001000 kn=0x4090008000 vn=0x409000c000 out=0x4090020000 expect=OK
TREE seq=147 nodes=16 grp=4 par=0x40b0000000 q=0x40b0001000 kn=0x40b0008000 vn=0x40b000c000 out=0x40b0020000 expect=OK
TREE seq=148 nodes=16 grp=4 par=0x40d0000000 q=0x40d0001000 kn=0x40d0008000 vn=0x40d000c000 out=0x40d0020000 expect=OK
# Wait for a spill of tenant 3's job
wait write range=0x40_0203_0000..0x40_0203_8400 timeout=400000
expect pending=1 ten=3

# Node 1 becomes a second root. The tree was judged at setup and the fills rebuild the masks
# from the copy taken then, so the job completes with the outputs of the tree it was given.
parents addr=0x4030000000 list=-1,-1
wait
# SPILL_COUNT and FILL_COUNT against the page-level model of the round with stints, spills ahead
# and the furthest-next-visit victim (dv/scripts/sched_model.py). Over both readings of a
# tenant's next visit that the rule leaves open (round order alone, or skipping the picks that
# leave the tenant in debt), stints counted in charged or in array cycles, and drawn setup, spill,
# fill and finalize times, the model gives 24 to 42 spills and as many fills. At STINT 0
# it gives 112 to 130, so a count in the range shows the stints and the victim rule at work.
counters expect spills=24..42 fills=24..42 unfilled=0
check
