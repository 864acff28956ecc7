# TREEs aborted between their reservation and the switch of their copy-on-write. Each TREE runs
# on a sequence whose partial last page is shared with a fork, so it reserves a copy, and one
# transfer of it fails: the setup read of q or par held back and then failed, a block-table read
# of a line pushed out of the cache, or the first page read or write. The fork's pages must keep
# their counts wherever the copy was not switched, and the pool must stay partitioned.
seed 4107
pool pages=256
mem read=20..80 write=60..160 awstall=30

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=16
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8

# Setup read of q held back, then failed: no change at all
SEQ_NEW ten=3 seq=64
APPEND seq=64 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=64 new=65 expect=OK
wait
expect seq=65 pages=2
hold read range=0x40_3001_0000..0x40_3001_1000
error read range=0x40_3001_0000..0x40_3001_1000 count=1 beat=middle
TREE seq=64 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait cycles=3000
hold release
wait
error clear
expect seq=65 pages=2
expect seq=64 pages=2
reg read USED ten=3 expect=model

# Setup read of par held back, then failed
SEQ_NEW ten=3 seq=66
APPEND seq=66 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=66 new=67 expect=OK
wait
hold read range=0x40_3000_0000..0x40_3000_0040
error read range=0x40_3000_0000..0x40_3000_0040 count=1
TREE seq=66 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait cycles=3000
hold release
wait
error clear
expect seq=67 pages=2
reg read USED ten=3 expect=model

# Table read of the sequence's line after it is pushed out of the cache. Sequences 124, 188,
# 252 and 316 put their line 0 in the set of line 0 of sequence 60, and the first read of its
# table slot fails, at once or after being held back. Whether the TREE fails depends on where the
# engine looks the line up, so its status is left to the model, and the empty ACCEPT drops any
# draft rows.
SEQ_NEW ten=3 seq=60 bt=0x40_0040_0000
APPEND seq=60 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=60 new=61 expect=OK
SEQ_NEW ten=3 seq=124
SEQ_NEW ten=3 seq=188
SEQ_NEW ten=3 seq=252
SEQ_NEW ten=3 seq=316
wait
APPEND seq=124 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=188 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=252 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=316 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
wait
error read range=0x40_0040_0000..0x40_0040_1000 count=1 beat=first
TREE seq=60 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000
ACCEPT seq=60 path=
wait
error clear
reg read USED ten=3 expect=model
check

SEQ_NEW ten=3 seq=62 bt=0x40_0041_0000
APPEND seq=62 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=62 new=63 expect=OK
SEQ_NEW ten=3 seq=126
SEQ_NEW ten=3 seq=190
SEQ_NEW ten=3 seq=254
SEQ_NEW ten=3 seq=318
wait
APPEND seq=126 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=190 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=254 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
APPEND seq=318 tok=1 k=0x40_2000_0000 v=0x40_2100_0000
wait
hold read range=0x40_0041_0000..0x40_0041_1000
error read range=0x40_0041_0000..0x40_0041_1000 count=1 beat=first
TREE seq=62 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000
ACCEPT seq=62 path=
wait cycles=3000
hold release
wait
error clear
reg read USED ten=3 expect=model
check

# First page read and first page write of the TREE fail
SEQ_NEW ten=3 seq=68
APPEND seq=68 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=68 new=69 expect=OK
wait
error read range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=68 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

SEQ_NEW ten=3 seq=70
APPEND seq=70 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=70 new=71 expect=OK
wait
error write range=0x44_0000_0000..0x44_0020_0000 count=1
TREE seq=70 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=AXI_ERROR
wait
error clear
reg read USED ten=3 expect=model
check

# Every sequence still runs a TREE and frees to an empty charge
TREE seq=60 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3005_0000 expect=OK
ACCEPT seq=60 path=0,1
wait
TREE seq=68 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3006_0000 expect=OK
ACCEPT seq=68 path=
wait
FREE seq=60
FREE seq=61
FREE seq=62
FREE seq=63
FREE seq=64
FREE seq=65
FREE seq=66
FREE seq=67
FREE seq=68
FREE seq=69
FREE seq=70
FREE seq=71
FREE seq=124
FREE seq=188
FREE seq=252
FREE seq=316
FREE seq=126
FREE seq=190
FREE seq=254
FREE seq=318
wait
reg read USED ten=3 expect=0
check
