# Page counts of a forked sequence after its commands fail on table, walk, page and write errors
seed 312
pool pages=256
mem read=10..100 write=10..80

data addr=0x40_2000_0000 rows=64
data addr=0x40_2100_0000 rows=64
parents addr=0x40_3000_0000 nodes=12 shape=random
data addr=0x40_3001_0000 rows=24
data addr=0x40_3002_0000 rows=12
data addr=0x40_3003_0000 rows=12

# Parent of 40 tokens, so its third page is partial, and a child sharing all three
SEQ_NEW ten=3 seq=60 bt=0x40_0040_0000
APPEND seq=60 tok=40 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=60 new=61 bt=0x40_0041_0000 expect=OK
wait
expect seq=60 pages=2

# Prefix read of the child's TREE fails after the shared partial page is copied
error read range=0x44_0000_0000..0x44_0020_0000 count=2 beat=middle
TREE seq=61 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

# Draft-row write of the child's TREE fails
error write range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=61 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

# A second child shares the pages again
FORK seq=60 new=62 bt=0x40_0042_0000 expect=OK
wait

# The first pool read, and then the first pool write, of the second child's TREE fails
error read range=0x44_0000_0000..0x44_0020_0000 count=1 beat=first
TREE seq=62 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
check
error write range=0x44_0000_0000..0x44_0020_0000 count=1 resp=decerr
TREE seq=62 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
check

# Its APPEND fails on a source read
error read range=0x40_2100_0000..0x40_2100_0a00 count=1 beat=first resp=decerr
APPEND seq=62 tok=10 k=0x40_2000_0000 v=0x40_2100_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

# Output write of the second child's TREE fails
error write range=0x40_3004_0000..0x40_3004_1800 count=1 resp=decerr
TREE seq=62 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

# FORK of the child fails on its walk read and on its child-table write
error read range=0x40_0042_0000..0x40_0042_1000 count=1
FORK seq=62 new=63 bt=0x40_0043_0000 expect=AXI_ERROR
wait
error clear
error write range=0x40_0043_0000..0x40_0043_1000 count=1
FORK seq=62 new=63 bt=0x40_0043_0000 expect=AXI_ERROR
wait
error clear
check

# FREE of the first child fails on its walk, then succeeds
error read range=0x40_0041_0000..0x40_0041_1000 count=1 beat=first
FREE seq=61 expect=AXI_ERROR
wait
error clear
check
FREE seq=61 expect=OK
wait
check

# A good TREE on the second child, an ACCEPT whose row move fails, and the frees
TREE seq=62 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3006_0000 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=1
ACCEPT seq=62 path=3,5,9 expect=AXI_ERROR
wait
error clear
check
FREE seq=60 expect=OK
FREE seq=62 expect=OK
wait
reg read USED ten=3 expect=0
check
