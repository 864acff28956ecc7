# Failed row moves of ACCEPT: reads and writes with SLVERR and DECERR on the first and on a
# later burst, each followed by an ACCEPT of the empty path, then serving steps of tenants 3 and 4
seed 85
mem read=5..30 write=5..30
# Keep the pool small, so that the final check reads few page counts
pool pages=256

data addr=0x40_2000_0000 rows=37
data addr=0x40_2100_0000 rows=37
parents addr=0x40_3000_0000 nodes=23 shape=random
data addr=0x40_3000_1000 rows=46
data addr=0x40_3000_8000 rows=23
data addr=0x40_3000_c000 rows=23
data addr=0x40_4000_0000 rows=37
data addr=0x40_4100_0000 rows=37
parents addr=0x40_4200_0000 nodes=23 shape=random
data addr=0x40_4200_1000 rows=46
data addr=0x40_4200_8000 rows=23
data addr=0x40_4200_c000 rows=23

# Positions 37 to 59 hold the draft rows, and the path moves three of them, the last across a
# page boundary, as three runs of one row, each a K and a V burst
SEQ_NEW ten=3 seq=30
APPEND seq=30 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
wait

# Move read, SLVERR on the first beat of the first burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3002_0000 expect=OK
wait
error read range=0x44_0000_0000..0x44_0020_0000 count=1 beat=first
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=1
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move read, DECERR on a middle beat of the third burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3004_0000 expect=OK
wait
error read range=0x44_0000_0000..0x44_0020_0000 count=3 beat=middle resp=decerr
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=2
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move read, DECERR on the first beat of the first burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3006_0000 expect=OK
wait
error read range=0x44_0000_0000..0x44_0020_0000 count=1 beat=first resp=decerr
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=3
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move read, SLVERR on a middle beat of the second burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3008_0000 expect=OK
wait
error read range=0x44_0000_0000..0x44_0020_0000 count=2 beat=middle
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=4
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move write, SLVERR on the first burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_300a_0000 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=1
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=5
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move write, DECERR on the third burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_300c_0000 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=3 resp=decerr
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=6
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move write, DECERR on the first burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_300e_0000 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=1 resp=decerr
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=7
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

# Move write, SLVERR on the last burst: L and S stay, no page is released
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3010_0000 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=6
ACCEPT seq=30 path=0,2,7,11 expect=AXI_ERROR
wait
error clear
expect seq=30 pages=1
reg read USED ten=3 expect=model
reg read AXI_ERROR_COUNT expect=8
ACCEPT seq=30 path= expect=OK
wait
reg read USED ten=3 expect=model

reg read FAULT_COUNT expect=0

# The same path moves its rows once nothing fails
TREE seq=30 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3020_0000 expect=OK
ACCEPT seq=30 path=0,2,7,11 expect=OK
wait
reg read USED ten=3 expect=model

# Serving steps of tenant 4 and of tenant 3
SEQ_NEW ten=4 seq=40
APPEND seq=40 tok=37 k=0x40_4000_0000 v=0x40_4100_0000
FORK seq=40 new=41
TREE seq=41 nodes=23 grp=2 par=0x40_4200_0000 q=0x40_4200_1000 kn=0x40_4200_8000 vn=0x40_4200_c000 out=0x40_4202_0000 expect=OK
ACCEPT seq=41 path=0,2,7,11
FREE seq=40
FORK seq=30 new=31
TREE seq=31 nodes=23 grp=2 par=0x40_3000_0000 q=0x40_3000_1000 kn=0x40_3000_8000 vn=0x40_3000_c000 out=0x40_3022_0000 expect=OK
ACCEPT seq=31 path=0,2,7,11 expect=OK
FREE seq=30 expect=OK
wait
check
