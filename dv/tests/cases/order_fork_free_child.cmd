# FORK then FREE of the child, with the completion path held back and tenant 5's completion
# ring kept full. The FREE names the FORK's new sequence, so it waits for the FORK and must
# complete after it with OK, leaving the parent's counts as before the FORK.
seed 4106
pool pages=256
mem read=10..60 write=40..120 awstall=40
tenant 5 cq=4

data addr=0x40_2000_0000 rows=60
data addr=0x40_2100_0000 rows=60
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

SEQ_NEW ten=3 seq=55
APPEND seq=55 tok=50 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=206
wait

# Fill tenant 5's completion ring and keep it full
cq hold ten=5
SEQ_NEW ten=5 seq=210
SEQ_NEW ten=5 seq=211
SEQ_NEW ten=5 seq=212
SEQ_NEW ten=5 seq=213
SEQ_NEW ten=5 seq=214

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=206 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=56

FORK seq=55 new=57 expect=OK
FREE seq=57 expect=OK
FORK seq=55 new=58 expect=OK
FREE seq=58 expect=OK
wait cycles=4000
hold release
wait ten=3
expect seq=55 pages=1
cq release ten=5
wait
reg read USED ten=3 expect=model
check
