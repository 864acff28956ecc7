# FREE then SEQ_NEW of the same number and table slot, with the FREE held on its table
# write-back and the completion unit held on a TREE's completion. The SEQ_NEW is checked again
# after the FREE, so it must complete after it and with OK.
seed 4805
pool pages=256
mem read=10..60 write=40..120 awstall=40

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
data addr=0x40_4000_0000 rows=40
data addr=0x40_4100_0000 rows=40
parents addr=0x40_4200_0000 nodes=4 shape=random
data addr=0x40_4201_0000 rows=4
data addr=0x40_4202_0000 rows=4
data addr=0x40_4203_0000 rows=4

# Build the sequence, the four that share its table set, and tenant 4's prefix
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000
APPEND seq=40 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=104
SEQ_NEW ten=3 seq=168
SEQ_NEW ten=3 seq=232
SEQ_NEW ten=3 seq=296
SEQ_NEW ten=4 seq=200
APPEND seq=200 tok=16 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait

# Push line 0 of sequence 40 out of the cache and hold its write-back B
hold write range=0x40_0030_0000..0x40_0031_0000
APPEND seq=104 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=168 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=232 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=296 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
wait cycles=2000

# FREE waits for that B, and the SEQ_NEW of the same number and slot waits for the FREE
FREE seq=40 expect=OK
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000 expect=OK
wait cycles=3000

# Block every AW as tenant 4's TREE finishes its outputs, then release the write-back B, so that
# the TREE's, the FREE's and the SEQ_NEW's completions meet at the completion unit
TREE seq=200 nodes=4 grp=1 par=0x40_4200_0000 q=0x40_4201_0000 kn=0x40_4202_0000 vn=0x40_4203_0000 out=0x40_4204_0000 expect=OK
wait write range=0x40_4204_0000..0x40_4204_0400
wait cycles=20
mem read=10..60 write=40..120 awstall=100
hold release
wait cycles=300
mem read=10..60 write=40..120 awstall=40
wait
check
