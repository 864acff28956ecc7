# STATUS.IDLE with the engine off while the write-back caused by a TREE's table line read ahead is held
seed 911
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=80
data addr=0x40_2100_0000 rows=80
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=16
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8

# Line 0 of sequences 5, 69, 133 and 197 falls in one cache set, and the APPENDs leave all four
# ways modified
SEQ_NEW ten=3 seq=5 bt=0x40_0040_0000
SEQ_NEW ten=3 seq=69 bt=0x40_0040_1000
SEQ_NEW ten=3 seq=133 bt=0x40_0040_2000
SEQ_NEW ten=3 seq=197 bt=0x40_0040_3000
APPEND seq=5 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
APPEND seq=69 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
APPEND seq=133 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
APPEND seq=197 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# The child's table goes to memory only, so its line 0, in the same set, is not cached
FORK seq=5 new=261 bt=0x40_0041_0000 expect=OK
wait

# Hold the TREE's read ahead of its line 0, which its own lookup then waits for, and hold the B
# of the modified line that the fill evicts
hold read range=0x40_0041_0000..0x40_0041_1000
hold write range=0x40_0040_0000..0x40_0040_4000
TREE seq=261 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3005_0000 expect=OK
wait read range=0x40_0041_0000..0x40_0041_1000 timeout=20000
wait cycles=500
expect pending=1 ten=3
hold release range=0x40_0041_0000..0x40_0041_1000
wait write range=0x40_0040_0000..0x40_0040_4000 timeout=20000

# The TREE completes with the B still held, and the engine is turned off
wait cycles=3000
expect pending=0 ten=3
reg write CTRL value=0
wait cycles=500
reg read STATUS mask=1 expect=0
hold release range=0x40_0040_0000..0x40_0040_4000
port idle

# Run the sequences on with the engine on again
ACCEPT seq=261 path=0,1 expect=OK
wait
FREE seq=261 expect=OK
FREE seq=5 expect=OK
FREE seq=69 expect=OK
FREE seq=133 expect=OK
FREE seq=197 expect=OK
wait
check
