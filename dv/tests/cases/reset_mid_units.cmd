# Resets in the middle of SEQ_NEW, a table walk, a write-back, a copy-on-write and a FREE walk,
# each followed by register reads in the first cycle after reset and a full serving step
seed 78
mem read=50..300 write=50..300 rstall=10

data addr=0x40_2400_0000 rows=2000
data addr=0x40_2500_0000 rows=2000
data addr=0x40_4400_0000 rows=100
data addr=0x40_4500_0000 rows=100

# Reset while SEQ_NEWs of three tenants are decoded
SEQ_NEW ten=3 seq=17
SEQ_NEW ten=4 seq=5
SEQ_NEW ten=5 seq=40
SEQ_NEW ten=3 seq=18
wait fetched ten=3
wait cycles=2
reset cycles=2
data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
SEQ_NEW ten=4 seq=5 expect=OK
APPEND seq=5 tok=20 k=0x40_4400_0000 v=0x40_4500_0000 expect=OK
FORK seq=5 new=69 expect=OK
wait
check
FREE seq=18
FREE seq=5
FREE seq=69
wait

# Reset in the middle of a FORK's table walk over 125 pages
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=2000 k=0x40_2400_0000 v=0x40_2500_0000
wait
mem read=400..500
FORK seq=17 new=18
wait fetched ten=3
wait cycles=150
reset cycles=3
mem read=50..300
data addr=0x40_2010_0000 rows=37
data addr=0x40_2110_0000 rows=37
parents addr=0x40_3010_0000 nodes=23 shape=random
data addr=0x40_3010_1000 rows=46
data addr=0x40_3010_8000 rows=23
data addr=0x40_3010_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2010_0000 v=0x40_2110_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_3010_0000 q=0x40_3010_1000 kn=0x40_3010_8000 vn=0x40_3010_c000 out=0x40_3012_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
SEQ_NEW ten=4 seq=5 expect=OK
APPEND seq=5 tok=20 k=0x40_4400_0000 v=0x40_4500_0000 expect=OK
FORK seq=5 new=69 expect=OK
wait
check
FREE seq=18
FREE seq=5
FREE seq=69
wait

# Reset while evicted table lines wait for their write responses
mem write=1500..2000
SEQ_NEW ten=4 seq=5
SEQ_NEW ten=4 seq=69
SEQ_NEW ten=4 seq=133
SEQ_NEW ten=4 seq=197
SEQ_NEW ten=4 seq=261
APPEND seq=5 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
APPEND seq=69 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
APPEND seq=133 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
APPEND seq=197 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
APPEND seq=261 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
wait
FREE seq=5
FREE seq=69
APPEND seq=133 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
APPEND seq=197 tok=40 k=0x40_4400_0000 v=0x40_4500_0000
wait cycles=1000
reset cycles=4
mem write=50..300
data addr=0x40_2020_0000 rows=37
data addr=0x40_2120_0000 rows=37
parents addr=0x40_3020_0000 nodes=23 shape=random
data addr=0x40_3020_1000 rows=46
data addr=0x40_3020_8000 rows=23
data addr=0x40_3020_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2020_0000 v=0x40_2120_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_3020_0000 q=0x40_3020_1000 kn=0x40_3020_8000 vn=0x40_3020_c000 out=0x40_3022_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
SEQ_NEW ten=4 seq=5 expect=OK
APPEND seq=5 tok=20 k=0x40_4400_0000 v=0x40_4500_0000 expect=OK
FORK seq=5 new=69 expect=OK
wait
check
FREE seq=18
FREE seq=5
FREE seq=69
wait

# Reset in the middle of a copy-on-write of a shared partial page
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=20 k=0x40_2400_0000 v=0x40_2500_0000
FORK seq=17 new=18
wait
mem read=400..500 write=400..500
APPEND seq=17 tok=30 k=0x40_2400_2000 v=0x40_2500_2000
wait fetched ten=3
wait cycles=300
reset cycles=3
mem read=50..300 write=50..300
data addr=0x40_2030_0000 rows=37
data addr=0x40_2130_0000 rows=37
parents addr=0x40_3030_0000 nodes=23 shape=random
data addr=0x40_3030_1000 rows=46
data addr=0x40_3030_8000 rows=23
data addr=0x40_3030_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2030_0000 v=0x40_2130_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_3030_0000 q=0x40_3030_1000 kn=0x40_3030_8000 vn=0x40_3030_c000 out=0x40_3032_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
SEQ_NEW ten=4 seq=5 expect=OK
APPEND seq=5 tok=20 k=0x40_4400_0000 v=0x40_4500_0000 expect=OK
FORK seq=5 new=69 expect=OK
wait
check
FREE seq=18
FREE seq=5
FREE seq=69
wait

# Reset in the middle of a FREE's walk of a shared table
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=2000 k=0x40_2400_0000 v=0x40_2500_0000
FORK seq=17 new=18
wait
mem read=400..500
FREE seq=17
wait fetched ten=3
wait cycles=150
reset cycles=1
mem read=50..300
data addr=0x40_2040_0000 rows=37
data addr=0x40_2140_0000 rows=37
parents addr=0x40_3040_0000 nodes=23 shape=random
data addr=0x40_3040_1000 rows=46
data addr=0x40_3040_8000 rows=23
data addr=0x40_3040_c000 rows=23
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2040_0000 v=0x40_2140_0000 expect=OK
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_3040_0000 q=0x40_3040_1000 kn=0x40_3040_8000 vn=0x40_3040_c000 out=0x40_3042_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11 expect=OK
FREE seq=17 expect=OK
SEQ_NEW ten=4 seq=5 expect=OK
APPEND seq=5 tok=20 k=0x40_4400_0000 v=0x40_4500_0000 expect=OK
FORK seq=5 new=69 expect=OK
wait
check
FREE seq=18
FREE seq=5
FREE seq=69
wait
