# APPEND then FORK of the same parent, with the completion path held back. The APPEND copies the
# shared partial page first. The FORK waits for the APPEND, so it must complete after it and give
# the child the new length and table.
seed 4105
pool pages=256
mem read=10..60 write=40..120 awstall=40

data addr=0x40_2000_0000 rows=60
data addr=0x40_2100_0000 rows=60
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

SEQ_NEW ten=3 seq=51
APPEND seq=51 tok=21 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=51 new=52 expect=OK
SEQ_NEW ten=4 seq=205
wait

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=205 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=53

APPEND seq=51 tok=30 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=51 new=54 expect=OK
APPEND seq=54 tok=4 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=4000
hold release
wait
reg read USED ten=3 expect=model
check
