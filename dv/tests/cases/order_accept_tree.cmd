# ACCEPT then TREE on one sequence, with the completion path held back. The TREE waits for the
# ACCEPT, so it must complete after it and attend over the accepted rows.
seed 4103
pool pages=256
mem read=10..60 write=40..120 awstall=40

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=12 shape=random
data addr=0x40_3001_0000 rows=24
data addr=0x40_3002_0000 rows=12
data addr=0x40_3003_0000 rows=12
parents addr=0x40_3100_0000 nodes=6 shape=chain
data addr=0x40_3101_0000 rows=12
data addr=0x40_3102_0000 rows=6
data addr=0x40_3103_0000 rows=6
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

SEQ_NEW ten=3 seq=45
APPEND seq=45 tok=29 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=203
wait
TREE seq=45 nodes=12 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
wait

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=203 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=46

# Accept a path across the page boundary, then a TREE over the new length
ACCEPT seq=45 path=0,2,5,7,11 expect=OK
TREE seq=45 nodes=6 grp=2 par=0x40_3100_0000 q=0x40_3101_0000 kn=0x40_3102_0000 vn=0x40_3103_0000 out=0x40_3104_0000 expect=OK
ACCEPT seq=45 path=0,1,2 expect=OK
wait cycles=4000
hold release
wait
reg read USED ten=3 expect=model
check
