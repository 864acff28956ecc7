# Register writes whose address and data arrive in either order and cycles apart, doorbells
# included, while two tenants run serving steps
seed 306
pool pages=512
mem read=20..200 write=20..150 rstall=10 interleave=on reorder=on

data addr=0x40_2000_0000 rows=77
data addr=0x40_2100_0000 rows=77
parents addr=0x40_2400_0000 nodes=23 shape=random
data addr=0x40_2400_1000 rows=46
data addr=0x40_2400_8000 rows=23
data addr=0x40_2400_c000 rows=23
data addr=0x41_6000_0000 rows=50
data addr=0x41_6100_0000 rows=50
parents addr=0x41_6400_0000 nodes=16 shape=random
data addr=0x41_6400_1000 rows=64
data addr=0x41_6400_8000 rows=16
data addr=0x41_6400_c000 rows=16

# Address ahead of the data
lite awdelay=0 wdelay=8
SEQ_NEW ten=3 seq=17
APPEND seq=17 tok=77 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=13 seq=30
APPEND seq=30 tok=50 k=0x41_6000_0000 v=0x41_6100_0000 expect=OK
reg write WEIGHT ten=3 value=3
reg read WEIGHT ten=3 expect=3
reg write QUANTUM value=0x1234
reg read QUANTUM expect=0x1234
port write WEIGHT ten=13 value=7 strobe=0x7 resp=slverr
reg read WEIGHT ten=13 expect=1
wait

# Data ahead of the address
lite awdelay=8 wdelay=0
FORK seq=17 new=18 expect=OK
TREE seq=18 nodes=23 grp=2 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2401_0000 expect=OK
FORK seq=30 new=31 expect=OK
TREE seq=31 nodes=16 grp=4 par=0x41_6400_0000 q=0x41_6400_1000 kn=0x41_6400_8000 vn=0x41_6400_c000 out=0x41_6401_0000 expect=OK
reg write WEIGHT ten=13 value=2
reg read WEIGHT ten=13 expect=2
port write QUANTUM value=0 resp=slverr
reg read QUANTUM expect=0x1234
port write addr=0x0205C value=1 resp=slverr
wait

# Either order, each write drawing its own delays, with responses stalled
lite awdelay=5 wdelay=5
lite stall=30
ACCEPT seq=18 path=0,2,7 expect=OK
ACCEPT seq=31 path=0,1 expect=OK
reg write QUANTUM value=0x100
reg read QUANTUM expect=0x100
reg write WEIGHT ten=3 value=1
reg write WEIGHT ten=13 value=1
reg read WEIGHT ten=3 expect=1
FREE seq=17 expect=OK
FREE seq=30 expect=OK
port write LIMIT ten=3 value=65537 resp=slverr
reg read LIMIT ten=3 expect=512
wait
check
