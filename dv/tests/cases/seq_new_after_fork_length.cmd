# SEQ_NEW refused after a FORK ahead of it made its sequence live reports the forked length
seed 601
data addr=0x40_2000_0000 rows=20
data addr=0x40_2100_0000 rows=20

# Each round rings one doorbell for FORK P to C and SEQ_NEW C, and holds the B response of the
# FORK's child-table write until the SEQ_NEW's descriptor has been read, so the SEQ_NEW waits while
# C is BUSY. Whether the SEQ_NEW is decided again as the FORK ends depends on timing, so the rounds
# sweep L, the memory latency and the hold. Tenant 3's submission ring of 64 entries starts at
# 0x40_010c_0000, and round r puts its SEQ_NEW C in slot (6 r + 3) mod 64.

# Round 0: L = 12, latency 5..30, hold 400 cycles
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

# Round 1: L = 9, latency 5..30, hold 150 cycles
mem read=5..30 write=5..30
SEQ_NEW ten=3 seq=42 bt=0x40_0023_0000
APPEND seq=42 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0024_0000..0x40_0024_1000
port hold ten=3
FORK seq=42 new=43 bt=0x40_0024_0000 expect=OK
SEQ_NEW ten=3 seq=43 bt=0x40_0025_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0240..0x40_010c_0280
wait cycles=150
expect pending=2 ten=3
hold release range=0x40_0024_0000..0x40_0024_1000
wait
FREE seq=43 expect=OK
FREE seq=42 expect=OK
wait

# Round 2: L = 20, latency 5..30, hold 900 cycles
mem read=5..30 write=5..30
SEQ_NEW ten=3 seq=44 bt=0x40_0026_0000
APPEND seq=44 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0027_0000..0x40_0027_1000
port hold ten=3
FORK seq=44 new=45 bt=0x40_0027_0000 expect=OK
SEQ_NEW ten=3 seq=45 bt=0x40_0028_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_03c0..0x40_010c_0400
wait cycles=900
expect pending=2 ten=3
hold release range=0x40_0027_0000..0x40_0027_1000
wait
FREE seq=45 expect=OK
FREE seq=44 expect=OK
wait

# Round 3: L = 12, latency 1, hold 100 cycles
mem read=1 write=1
SEQ_NEW ten=3 seq=46 bt=0x40_0029_0000
APPEND seq=46 tok=12 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_002a_0000..0x40_002a_1000
port hold ten=3
FORK seq=46 new=47 bt=0x40_002a_0000 expect=OK
SEQ_NEW ten=3 seq=47 bt=0x40_002b_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0540..0x40_010c_0580
wait cycles=100
expect pending=2 ten=3
hold release range=0x40_002a_0000..0x40_002a_1000
wait
FREE seq=47 expect=OK
FREE seq=46 expect=OK
wait

# Round 4: L = 9, latency 1, hold 300 cycles
mem read=1 write=1
SEQ_NEW ten=3 seq=48 bt=0x40_002c_0000
APPEND seq=48 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_002d_0000..0x40_002d_1000
port hold ten=3
FORK seq=48 new=49 bt=0x40_002d_0000 expect=OK
SEQ_NEW ten=3 seq=49 bt=0x40_002e_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_06c0..0x40_010c_0700
wait cycles=300
expect pending=2 ten=3
hold release range=0x40_002d_0000..0x40_002d_1000
wait
FREE seq=49 expect=OK
FREE seq=48 expect=OK
wait

# Round 5: L = 20, latency 1, hold 600 cycles
mem read=1 write=1
SEQ_NEW ten=3 seq=50 bt=0x40_002f_0000
APPEND seq=50 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0030_0000..0x40_0030_1000
port hold ten=3
FORK seq=50 new=51 bt=0x40_0030_0000 expect=OK
SEQ_NEW ten=3 seq=51 bt=0x40_0031_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0840..0x40_010c_0880
wait cycles=600
expect pending=2 ten=3
hold release range=0x40_0030_0000..0x40_0030_1000
wait
FREE seq=51 expect=OK
FREE seq=50 expect=OK
wait

# Round 6: L = 12, latency 40..120, hold 600 cycles
mem read=40..120 write=40..120
SEQ_NEW ten=3 seq=52 bt=0x40_0032_0000
APPEND seq=52 tok=12 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0033_0000..0x40_0033_1000
port hold ten=3
FORK seq=52 new=53 bt=0x40_0033_0000 expect=OK
SEQ_NEW ten=3 seq=53 bt=0x40_0034_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_09c0..0x40_010c_0a00
wait cycles=600
expect pending=2 ten=3
hold release range=0x40_0033_0000..0x40_0033_1000
wait
FREE seq=53 expect=OK
FREE seq=52 expect=OK
wait

# Round 7: L = 9, latency 40..120, hold 1200 cycles
mem read=40..120 write=40..120
SEQ_NEW ten=3 seq=54 bt=0x40_0035_0000
APPEND seq=54 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0036_0000..0x40_0036_1000
port hold ten=3
FORK seq=54 new=55 bt=0x40_0036_0000 expect=OK
SEQ_NEW ten=3 seq=55 bt=0x40_0037_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0b40..0x40_010c_0b80
wait cycles=1200
expect pending=2 ten=3
hold release range=0x40_0036_0000..0x40_0036_1000
wait
FREE seq=55 expect=OK
FREE seq=54 expect=OK
wait

# Round 8: L = 20, latency 40..120, hold 2500 cycles
mem read=40..120 write=40..120
SEQ_NEW ten=3 seq=56 bt=0x40_0038_0000
APPEND seq=56 tok=20 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0039_0000..0x40_0039_1000
port hold ten=3
FORK seq=56 new=57 bt=0x40_0039_0000 expect=OK
SEQ_NEW ten=3 seq=57 bt=0x40_003a_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0cc0..0x40_010c_0d00
wait cycles=2500
expect pending=2 ten=3
hold release range=0x40_0039_0000..0x40_0039_1000
wait
FREE seq=57 expect=OK
FREE seq=56 expect=OK
wait

# Round 9: L = 9, latency 1, hold 150 cycles
mem read=1 write=1
SEQ_NEW ten=3 seq=58 bt=0x40_003b_0000
APPEND seq=58 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_003c_0000..0x40_003c_1000
port hold ten=3
FORK seq=58 new=59 bt=0x40_003c_0000 expect=OK
SEQ_NEW ten=3 seq=59 bt=0x40_003d_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0e40..0x40_010c_0e80
wait cycles=150
expect pending=2 ten=3
hold release range=0x40_003c_0000..0x40_003c_1000
wait
FREE seq=59 expect=OK
FREE seq=58 expect=OK
wait

# Round 10: L = 9, latency 5..30, hold 250 cycles
mem read=5..30 write=5..30
SEQ_NEW ten=3 seq=60 bt=0x40_003e_0000
APPEND seq=60 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_003f_0000..0x40_003f_1000
port hold ten=3
FORK seq=60 new=61 bt=0x40_003f_0000 expect=OK
SEQ_NEW ten=3 seq=61 bt=0x40_0040_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0fc0..0x40_010c_1000
wait cycles=250
expect pending=2 ten=3
hold release range=0x40_003f_0000..0x40_003f_1000
wait
FREE seq=61 expect=OK
FREE seq=60 expect=OK
wait

# Round 11: L = 9, latency 1, hold 50 cycles
mem read=1 write=1
SEQ_NEW ten=3 seq=62 bt=0x40_0041_0000
APPEND seq=62 tok=9 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
hold write range=0x40_0042_0000..0x40_0042_1000
port hold ten=3
FORK seq=62 new=63 bt=0x40_0042_0000 expect=OK
SEQ_NEW ten=3 seq=63 bt=0x40_0043_0000 expect=MALFORMED_COMMAND
port release ten=3
wait read range=0x40_010c_0140..0x40_010c_0180
wait cycles=50
expect pending=2 ten=3
hold release range=0x40_0042_0000..0x40_0042_1000
wait
FREE seq=63 expect=OK
FREE seq=62 expect=OK
wait
check
