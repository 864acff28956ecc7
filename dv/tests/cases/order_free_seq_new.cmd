# FREE then SEQ_NEW of the same sequence number and table slot, with the completion path held
# back. The SEQ_NEW waits for the FREE's lock, so it must complete after the FREE and with OK.
seed 4101
pool pages=256
mem read=10..60 write=40..120 awstall=40 wstall=20

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

# Build the sequence
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000
APPEND seq=40 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=200
wait

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=200 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=41

# Free and reopen on the same slot behind the held completions
FREE seq=40 expect=OK
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000 expect=OK
APPEND seq=40 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=4000
hold release
wait

# Push the sequence's dirty table line out of the cache and hold its write-back B, which FREE's
# completion must wait for. Sequences 104, 168, 232 and 296 share the set of line 0 of
# sequence 40. Block every AW when the B is released, so that FREE's completion and the
# SEQ_NEW's meet at the completion unit.
SEQ_NEW ten=3 seq=104
SEQ_NEW ten=3 seq=168
SEQ_NEW ten=3 seq=232
SEQ_NEW ten=3 seq=296
wait
hold write range=0x40_0030_0000..0x40_0031_0000
APPEND seq=104 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=168 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=232 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=296 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
wait cycles=2000
FREE seq=40 expect=OK
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000 expect=OK
wait cycles=3000
FREE seq=450 ten=5 expect=FOREIGN_SEQUENCE
FREE seq=451 ten=6 expect=FOREIGN_SEQUENCE
wait cycles=50
mem read=10..60 write=40..120 awstall=100
hold release
wait cycles=300
mem read=10..60 write=40..120 awstall=40 wstall=20
wait

# Do it again with the completions flowing and only AW backpressure
FREE seq=40 expect=OK
SEQ_NEW ten=3 seq=40 bt=0x40_0030_0000 expect=OK
wait
reg read USED ten=3 expect=model
check
