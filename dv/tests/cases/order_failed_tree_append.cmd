# A TREE that fails, then APPEND on the same sequence, with the completion path held back. The
# partial last page is shared with a fork, so the TREE reserves a copy. The APPEND waits for
# the TREE, so it must complete after it and find S back at 0.
seed 4104
pool pages=256
mem read=10..60 write=40..120 awstall=40

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=10 shape=random
parents addr=0x40_3000_0040 list=-1,0,1,-1
data addr=0x40_3001_0000 rows=20
data addr=0x40_3002_0000 rows=10
data addr=0x40_3003_0000 rows=10
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

SEQ_NEW ten=3 seq=47
APPEND seq=47 tok=21 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=47 new=48 expect=OK
SEQ_NEW ten=4 seq=204
wait

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=204 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=49

# A draft-row read fails after the reservation
error read range=0x40_3002_0000..0x40_3002_0a00 count=1 beat=middle
TREE seq=47 nodes=10 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
APPEND seq=47 tok=5 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=4000
hold release
wait
error clear
reg read USED ten=3 expect=model

# A malformed tree, which fails before its reservation, then APPEND
hold write range=0x40_0000_00c0..0x40_0000_00c4
FORK seq=47 new=50 expect=OK
TREE seq=47 nodes=4 grp=1 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
APPEND seq=47 tok=2 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=4000
hold release
wait
reg read USED ten=3 expect=model
check
