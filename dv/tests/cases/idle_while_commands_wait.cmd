# STATUS.IDLE read while a TREE, a FORK or an APPEND waits for a held response
seed 901
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
parents addr=0x40_3000_0000 nodes=8 shape=random
data addr=0x40_3001_0000 rows=16
data addr=0x40_3002_0000 rows=8
data addr=0x40_3003_0000 rows=8

SEQ_NEW ten=3 seq=40 bt=0x40_0020_0000
APPEND seq=40 tok=12 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# Each step holds one response of a running command, so STATUS.IDLE must read 0 until the release

# TREE output write held
hold write range=0x40_3004_0000..0x40_3005_0000
TREE seq=40 nodes=8 grp=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
wait cycles=3000
expect pending=1 ten=3
port busy
hold release range=0x40_3004_0000..0x40_3005_0000
wait
ACCEPT seq=40 path= expect=OK
wait

# FORK child-table write held
hold write range=0x40_0021_0000..0x40_0021_1000
FORK seq=40 new=41 bt=0x40_0021_0000 expect=OK
wait cycles=300
expect pending=1 ten=3
port busy
hold release range=0x40_0021_0000..0x40_0021_1000
wait

# APPEND page write held
hold write range=0x44_0000_0000..0x44_0200_0000
APPEND seq=40 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=300
expect pending=1 ten=3
port busy
hold release range=0x44_0000_0000..0x44_0200_0000
wait

# APPEND source read held
hold read range=0x40_2000_0000..0x40_2001_0000
APPEND seq=40 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait cycles=300
expect pending=1 ten=3
port busy
hold release range=0x40_2000_0000..0x40_2001_0000
wait

# With nothing running the engine stops and starts again
engine stop
engine start
FREE seq=41 expect=OK
FREE seq=40 expect=OK
wait
check
