# SEQ_NEW refused after a FORK ahead of it made its sequence live reports the forked length
seed 601
data addr=0x40_2000_0000 rows=20
data addr=0x40_2100_0000 rows=20

# Each round rings one doorbell for FORK P to C and SEQ_NEW C, and holds the B response of the
# FORK's child-table write until the SEQ_NEW's descriptor has been read, so the SEQ_NEW waits while
# C is BUSY. Tenant 3's submission ring starts at 0x40_010c_0000, and the SEQ_NEWs sit in its
# slots 3, 9 and 15.

# L = 12
mem read=5..30 write=5..30
SEQ_NEW ten=3 seq=40 bt=0x40_0020_0000
APPEND seq=40 tok=12 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0021_0000..0x40_0021_1000
port hold ten=3
FORK seq=40 new=41 bt=0x40_0021_0000 expect=OK
SEQ_NEW ten=3 seq=41 bt=0x40_0022_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_00c0..0x40_010c_0100
wait cycles=400
expect pending=2 ten=3
hold release range=0x40_0021_0000..0x40_0021_1000
wait
FREE seq=41 expect=OK
FREE seq=40 expect=OK
wait

# L = 9, with slower memory
mem read=40..120 write=40..120
SEQ_NEW ten=3 seq=50 bt=0x40_0023_0000
APPEND seq=50 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0024_0000..0x40_0024_1000
port hold ten=3
FORK seq=50 new=51 bt=0x40_0024_0000 expect=OK
SEQ_NEW ten=3 seq=51 bt=0x40_0025_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0240..0x40_010c_0280
wait cycles=1000
expect pending=2 ten=3
hold release range=0x40_0024_0000..0x40_0024_1000
wait
FREE seq=51 expect=OK
FREE seq=50 expect=OK
wait

# L = 20, over two pages, with fast memory
mem read=1 write=1
SEQ_NEW ten=3 seq=60 bt=0x40_0026_0000
APPEND seq=60 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0027_0000..0x40_0027_1000
port hold ten=3
FORK seq=60 new=61 bt=0x40_0027_0000 expect=OK
SEQ_NEW ten=3 seq=61 bt=0x40_0028_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_03c0..0x40_010c_0400
wait cycles=200
expect pending=2 ten=3
hold release range=0x40_0027_0000..0x40_0027_1000
wait
expect seq=60 pages=2
FREE seq=61 expect=OK
FREE seq=60 expect=OK
wait
check
