# TREE shapes over prefixes of 0, 1, 15, 16 and 17 tokens
seed 31
mem read=5..40 write=5..40 rstall=5

data addr=0x40_2000_0000 rows=17
data addr=0x40_2800_0000 rows=17

# Prefix of 0 tokens
SEQ_NEW ten=3 seq=30
parents addr=0x40_3000_0000 nodes=1 shape=chain
data addr=0x40_3000_1000 rows=1
data addr=0x40_3000_8000 rows=1
data addr=0x40_3000_c000 rows=1
TREE seq=30 nodes=1 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3010_0000 nodes=23 shape=random
data addr=0x40_3010_1000 rows=46
data addr=0x40_3010_8000 rows=23
data addr=0x40_3010_c000 rows=23
TREE seq=30 nodes=23 par=0x40_3010_0000 q=0x40_3010_1000 kn=0x40_3010_8000 vn=0x40_3010_c000 out=0x40_3012_0000 grp=2
ACCEPT seq=30 path=
parents addr=0x40_3020_0000 nodes=64 shape=random
data addr=0x40_3020_1000 rows=64
data addr=0x40_3020_8000 rows=64
data addr=0x40_3020_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3020_0000 q=0x40_3020_1000 kn=0x40_3020_8000 vn=0x40_3020_c000 out=0x40_3022_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3030_0000 nodes=16 shape=random
data addr=0x40_3030_1000 rows=64
data addr=0x40_3030_8000 rows=16
data addr=0x40_3030_c000 rows=16
TREE seq=30 nodes=16 par=0x40_3030_0000 q=0x40_3030_1000 kn=0x40_3030_8000 vn=0x40_3030_c000 out=0x40_3032_0000 grp=4
ACCEPT seq=30 path=
parents addr=0x40_3040_0000 nodes=64 shape=chain
data addr=0x40_3040_1000 rows=64
data addr=0x40_3040_8000 rows=64
data addr=0x40_3040_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3040_0000 q=0x40_3040_1000 kn=0x40_3040_8000 vn=0x40_3040_c000 out=0x40_3042_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3050_0000 nodes=64 shape=star
data addr=0x40_3050_1000 rows=64
data addr=0x40_3050_8000 rows=64
data addr=0x40_3050_c000 rows=64
TREE seq=30 nodes=64 par=0x40_3050_0000 q=0x40_3050_1000 kn=0x40_3050_8000 vn=0x40_3050_c000 out=0x40_3052_0000 grp=1
ACCEPT seq=30 path=
parents addr=0x40_3060_0000 nodes=40 shape=random
data addr=0x40_3060_1000 rows=40
data addr=0x40_3060_8000 rows=40
data addr=0x40_3060_c000 rows=40
TREE seq=30 nodes=40 par=0x40_3060_0000 q=0x40_3060_1000 kn=0x40_3060_8000 vn=0x40_3060_c000 out=0x40_3062_0000 grp=1
ACCEPT seq=30 path=

# Prefix of 1 tokens
SEQ_NEW ten=3 seq=31
APPEND seq=31 tok=1 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_3070_0000 nodes=1 shape=chain
data addr=0x40_3070_1000 rows=1
data addr=0x40_3070_8000 rows=1
data addr=0x40_3070_c000 rows=1
TREE seq=31 nodes=1 par=0x40_3070_0000 q=0x40_3070_1000 kn=0x40_3070_8000 vn=0x40_3070_c000 out=0x40_3072_0000 grp=1
ACCEPT seq=31 path=
parents addr=0x40_3080_0000 nodes=23 shape=random
data addr=0x40_3080_1000 rows=46
data addr=0x40_3080_8000 rows=23
data addr=0x40_3080_c000 rows=23
TREE seq=31 nodes=23 par=0x40_3080_0000 q=0x40_3080_1000 kn=0x40_3080_8000 vn=0x40_3080_c000 out=0x40_3082_0000 grp=2
ACCEPT seq=31 path=
parents addr=0x40_3090_0000 nodes=64 shape=random
data addr=0x40_3090_1000 rows=64
data addr=0x40_3090_8000 rows=64
data addr=0x40_3090_c000 rows=64
TREE seq=31 nodes=64 par=0x40_3090_0000 q=0x40_3090_1000 kn=0x40_3090_8000 vn=0x40_3090_c000 out=0x40_3092_0000 grp=1
ACCEPT seq=31 path=
parents addr=0x40_30a0_0000 nodes=16 shape=random
data addr=0x40_30a0_1000 rows=64
data addr=0x40_30a0_8000 rows=16
data addr=0x40_30a0_c000 rows=16
TREE seq=31 nodes=16 par=0x40_30a0_0000 q=0x40_30a0_1000 kn=0x40_30a0_8000 vn=0x40_30a0_c000 out=0x40_30a2_0000 grp=4
ACCEPT seq=31 path=
parents addr=0x40_30b0_0000 nodes=64 shape=chain
data addr=0x40_30b0_1000 rows=64
data addr=0x40_30b0_8000 rows=64
data addr=0x40_30b0_c000 rows=64
TREE seq=31 nodes=64 par=0x40_30b0_0000 q=0x40_30b0_1000 kn=0x40_30b0_8000 vn=0x40_30b0_c000 out=0x40_30b2_0000 grp=1
ACCEPT seq=31 path=
parents addr=0x40_30c0_0000 nodes=64 shape=star
data addr=0x40_30c0_1000 rows=64
data addr=0x40_30c0_8000 rows=64
data addr=0x40_30c0_c000 rows=64
TREE seq=31 nodes=64 par=0x40_30c0_0000 q=0x40_30c0_1000 kn=0x40_30c0_8000 vn=0x40_30c0_c000 out=0x40_30c2_0000 grp=1
ACCEPT seq=31 path=
parents addr=0x40_30d0_0000 nodes=40 shape=random
data addr=0x40_30d0_1000 rows=40
data addr=0x40_30d0_8000 rows=40
data addr=0x40_30d0_c000 rows=40
TREE seq=31 nodes=40 par=0x40_30d0_0000 q=0x40_30d0_1000 kn=0x40_30d0_8000 vn=0x40_30d0_c000 out=0x40_30d2_0000 grp=1
ACCEPT seq=31 path=

# Prefix of 15 tokens
SEQ_NEW ten=3 seq=32
APPEND seq=32 tok=15 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_30e0_0000 nodes=1 shape=chain
data addr=0x40_30e0_1000 rows=1
data addr=0x40_30e0_8000 rows=1
data addr=0x40_30e0_c000 rows=1
TREE seq=32 nodes=1 par=0x40_30e0_0000 q=0x40_30e0_1000 kn=0x40_30e0_8000 vn=0x40_30e0_c000 out=0x40_30e2_0000 grp=1
ACCEPT seq=32 path=
parents addr=0x40_30f0_0000 nodes=23 shape=random
data addr=0x40_30f0_1000 rows=46
data addr=0x40_30f0_8000 rows=23
data addr=0x40_30f0_c000 rows=23
TREE seq=32 nodes=23 par=0x40_30f0_0000 q=0x40_30f0_1000 kn=0x40_30f0_8000 vn=0x40_30f0_c000 out=0x40_30f2_0000 grp=2
ACCEPT seq=32 path=
parents addr=0x40_3100_0000 nodes=64 shape=random
data addr=0x40_3100_1000 rows=64
data addr=0x40_3100_8000 rows=64
data addr=0x40_3100_c000 rows=64
TREE seq=32 nodes=64 par=0x40_3100_0000 q=0x40_3100_1000 kn=0x40_3100_8000 vn=0x40_3100_c000 out=0x40_3102_0000 grp=1
ACCEPT seq=32 path=
parents addr=0x40_3110_0000 nodes=16 shape=random
data addr=0x40_3110_1000 rows=64
data addr=0x40_3110_8000 rows=16
data addr=0x40_3110_c000 rows=16
TREE seq=32 nodes=16 par=0x40_3110_0000 q=0x40_3110_1000 kn=0x40_3110_8000 vn=0x40_3110_c000 out=0x40_3112_0000 grp=4
ACCEPT seq=32 path=
parents addr=0x40_3120_0000 nodes=64 shape=chain
data addr=0x40_3120_1000 rows=64
data addr=0x40_3120_8000 rows=64
data addr=0x40_3120_c000 rows=64
TREE seq=32 nodes=64 par=0x40_3120_0000 q=0x40_3120_1000 kn=0x40_3120_8000 vn=0x40_3120_c000 out=0x40_3122_0000 grp=1
ACCEPT seq=32 path=
parents addr=0x40_3130_0000 nodes=64 shape=star
data addr=0x40_3130_1000 rows=64
data addr=0x40_3130_8000 rows=64
data addr=0x40_3130_c000 rows=64
TREE seq=32 nodes=64 par=0x40_3130_0000 q=0x40_3130_1000 kn=0x40_3130_8000 vn=0x40_3130_c000 out=0x40_3132_0000 grp=1
ACCEPT seq=32 path=
parents addr=0x40_3140_0000 nodes=40 shape=random
data addr=0x40_3140_1000 rows=40
data addr=0x40_3140_8000 rows=40
data addr=0x40_3140_c000 rows=40
TREE seq=32 nodes=40 par=0x40_3140_0000 q=0x40_3140_1000 kn=0x40_3140_8000 vn=0x40_3140_c000 out=0x40_3142_0000 grp=1
ACCEPT seq=32 path=

# Prefix of 16 tokens
SEQ_NEW ten=3 seq=33
APPEND seq=33 tok=16 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_3150_0000 nodes=1 shape=chain
data addr=0x40_3150_1000 rows=1
data addr=0x40_3150_8000 rows=1
data addr=0x40_3150_c000 rows=1
TREE seq=33 nodes=1 par=0x40_3150_0000 q=0x40_3150_1000 kn=0x40_3150_8000 vn=0x40_3150_c000 out=0x40_3152_0000 grp=1
ACCEPT seq=33 path=
parents addr=0x40_3160_0000 nodes=23 shape=random
data addr=0x40_3160_1000 rows=46
data addr=0x40_3160_8000 rows=23
data addr=0x40_3160_c000 rows=23
TREE seq=33 nodes=23 par=0x40_3160_0000 q=0x40_3160_1000 kn=0x40_3160_8000 vn=0x40_3160_c000 out=0x40_3162_0000 grp=2
ACCEPT seq=33 path=
parents addr=0x40_3170_0000 nodes=64 shape=random
data addr=0x40_3170_1000 rows=64
data addr=0x40_3170_8000 rows=64
data addr=0x40_3170_c000 rows=64
TREE seq=33 nodes=64 par=0x40_3170_0000 q=0x40_3170_1000 kn=0x40_3170_8000 vn=0x40_3170_c000 out=0x40_3172_0000 grp=1
ACCEPT seq=33 path=
parents addr=0x40_3180_0000 nodes=16 shape=random
data addr=0x40_3180_1000 rows=64
data addr=0x40_3180_8000 rows=16
data addr=0x40_3180_c000 rows=16
TREE seq=33 nodes=16 par=0x40_3180_0000 q=0x40_3180_1000 kn=0x40_3180_8000 vn=0x40_3180_c000 out=0x40_3182_0000 grp=4
ACCEPT seq=33 path=
parents addr=0x40_3190_0000 nodes=64 shape=chain
data addr=0x40_3190_1000 rows=64
data addr=0x40_3190_8000 rows=64
data addr=0x40_3190_c000 rows=64
TREE seq=33 nodes=64 par=0x40_3190_0000 q=0x40_3190_1000 kn=0x40_3190_8000 vn=0x40_3190_c000 out=0x40_3192_0000 grp=1
ACCEPT seq=33 path=
parents addr=0x40_31a0_0000 nodes=64 shape=star
data addr=0x40_31a0_1000 rows=64
data addr=0x40_31a0_8000 rows=64
data addr=0x40_31a0_c000 rows=64
TREE seq=33 nodes=64 par=0x40_31a0_0000 q=0x40_31a0_1000 kn=0x40_31a0_8000 vn=0x40_31a0_c000 out=0x40_31a2_0000 grp=1
ACCEPT seq=33 path=
parents addr=0x40_31b0_0000 nodes=40 shape=random
data addr=0x40_31b0_1000 rows=40
data addr=0x40_31b0_8000 rows=40
data addr=0x40_31b0_c000 rows=40
TREE seq=33 nodes=40 par=0x40_31b0_0000 q=0x40_31b0_1000 kn=0x40_31b0_8000 vn=0x40_31b0_c000 out=0x40_31b2_0000 grp=1
ACCEPT seq=33 path=

# Prefix of 17 tokens
SEQ_NEW ten=3 seq=34
APPEND seq=34 tok=17 k=0x40_2000_0000 v=0x40_2800_0000
parents addr=0x40_31c0_0000 nodes=1 shape=chain
data addr=0x40_31c0_1000 rows=1
data addr=0x40_31c0_8000 rows=1
data addr=0x40_31c0_c000 rows=1
TREE seq=34 nodes=1 par=0x40_31c0_0000 q=0x40_31c0_1000 kn=0x40_31c0_8000 vn=0x40_31c0_c000 out=0x40_31c2_0000 grp=1
ACCEPT seq=34 path=
parents addr=0x40_31d0_0000 nodes=23 shape=random
data addr=0x40_31d0_1000 rows=46
data addr=0x40_31d0_8000 rows=23
data addr=0x40_31d0_c000 rows=23
TREE seq=34 nodes=23 par=0x40_31d0_0000 q=0x40_31d0_1000 kn=0x40_31d0_8000 vn=0x40_31d0_c000 out=0x40_31d2_0000 grp=2
ACCEPT seq=34 path=
parents addr=0x40_31e0_0000 nodes=64 shape=random
data addr=0x40_31e0_1000 rows=64
data addr=0x40_31e0_8000 rows=64
data addr=0x40_31e0_c000 rows=64
TREE seq=34 nodes=64 par=0x40_31e0_0000 q=0x40_31e0_1000 kn=0x40_31e0_8000 vn=0x40_31e0_c000 out=0x40_31e2_0000 grp=1
ACCEPT seq=34 path=
parents addr=0x40_31f0_0000 nodes=16 shape=random
data addr=0x40_31f0_1000 rows=64
data addr=0x40_31f0_8000 rows=16
data addr=0x40_31f0_c000 rows=16
TREE seq=34 nodes=16 par=0x40_31f0_0000 q=0x40_31f0_1000 kn=0x40_31f0_8000 vn=0x40_31f0_c000 out=0x40_31f2_0000 grp=4
ACCEPT seq=34 path=
parents addr=0x40_3200_0000 nodes=64 shape=chain
data addr=0x40_3200_1000 rows=64
data addr=0x40_3200_8000 rows=64
data addr=0x40_3200_c000 rows=64
TREE seq=34 nodes=64 par=0x40_3200_0000 q=0x40_3200_1000 kn=0x40_3200_8000 vn=0x40_3200_c000 out=0x40_3202_0000 grp=1
ACCEPT seq=34 path=
parents addr=0x40_3210_0000 nodes=64 shape=star
data addr=0x40_3210_1000 rows=64
data addr=0x40_3210_8000 rows=64
data addr=0x40_3210_c000 rows=64
TREE seq=34 nodes=64 par=0x40_3210_0000 q=0x40_3210_1000 kn=0x40_3210_8000 vn=0x40_3210_c000 out=0x40_3212_0000 grp=1
ACCEPT seq=34 path=
parents addr=0x40_3220_0000 nodes=40 shape=random
data addr=0x40_3220_1000 rows=40
data addr=0x40_3220_8000 rows=40
data addr=0x40_3220_c000 rows=40
TREE seq=34 nodes=40 par=0x40_3220_0000 q=0x40_3220_1000 kn=0x40_3220_8000 vn=0x40_3220_c000 out=0x40_3222_0000 grp=1
ACCEPT seq=34 path=

wait
check
