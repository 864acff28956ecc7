# AxPROT on the register port: the register blocks take privileged accesses only, doorbell pages
# take any, and bits 1 and 2 are ignored
seed 76
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23

# Non-privileged reads return 0 with SLVERR, privileged ones the value whatever bits 1 and 2 hold
reg read ID prot=0 resp=slverr expect=0
reg read VERSION prot=2 resp=slverr expect=0
reg read QUANTUM prot=4 resp=slverr expect=0
reg read USED ten=3 prot=6 resp=slverr expect=0
reg read LIMIT ten=15 prot=0 resp=slverr expect=0
reg read ID prot=1 expect=0x59445341
reg read ID prot=3 expect=0x59445341
reg read ID prot=5 expect=0x59445341
reg read ID prot=7 expect=0x59445341

# Non-privileged writes are refused and change nothing
reg write QUANTUM value=0x200 prot=0 resp=slverr
reg read QUANTUM expect=0x100
reg write WEIGHT ten=3 value=4 prot=6 resp=slverr
reg read WEIGHT ten=3 expect=1
reg write LIMIT ten=3 value=2 prot=2 resp=slverr
reg read LIMIT ten=3 expect=4096
reg write RING_CTRL ten=3 value=0 prot=4 resp=slverr
reg write CTRL value=0 prot=0 resp=slverr
reg read CTRL expect=1

# Privileged writes with bits 1 and 2 set take effect
reg write WEIGHT ten=3 value=2 prot=7
reg read WEIGHT ten=3 expect=2
reg write WEIGHT ten=3 value=1 prot=3
reg read WEIGHT ten=3 expect=1

# Doorbells rung with AxPROT 0, 1, 2 and 7 all work
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait
lite doorbell_prot=1
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3004_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait
lite doorbell_prot=2
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3006_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait
lite doorbell_prot=7
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
FORK seq=17 new=18
TREE seq=18 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3008_0000 expect=OK
ACCEPT seq=18 path=0,2,7,11
FREE seq=17
FREE seq=18
wait

# Non-privileged accesses while commands run
lite doorbell_prot=0
SEQ_NEW ten=3 seq=20
APPEND seq=20 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
reg read CMD_COUNT prot=0 resp=slverr expect=0
reg write WEIGHT ten=3 value=9 prot=0 resp=slverr
TREE seq=20 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_300a_0000 expect=OK
reg read WEIGHT ten=3 expect=1
wait
check
