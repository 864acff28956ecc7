# Failed descriptor fetch, completion write and MSI write
seed 62
mem read=5..30 write=5..30

data addr=0x40_4000_0000 rows=20
data addr=0x40_4100_0000 rows=20

# A descriptor fetch error halts the ring and keeps the descriptor
error read range=0x40_0110_0000..0x40_0110_1000 count=1
SEQ_NEW ten=4 seq=110
wait cycles=3000
expect pending=1 ten=4
wait cycles=100
reg read RING_STATUS ten=4 mask=3 expect=3
reg write RING_CTRL ten=4 value=3
wait ten=4

# A completion write error loses the entry and halts the ring
error write range=0x40_0184_0000..0x40_0184_0400 count=1
APPEND seq=110 tok=5 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait ten=4
wait cycles=100
reg read RING_STATUS ten=4 mask=5 expect=5
reg write RING_CTRL ten=4 value=3
APPEND seq=110 tok=5 k=0x40_4000_0500 v=0x40_4100_0500 expect=OK
wait ten=4

# An MSI write error is recorded and the ring goes on
error write range=0x40_0000_0100..0x40_0000_0104 count=1
APPEND seq=110 tok=5 k=0x40_4000_0a00 v=0x40_4100_0a00 expect=OK
wait
wait cycles=100
reg read RING_STATUS ten=4 mask=9 expect=8
APPEND seq=110 tok=5 k=0x40_4000_0f00 v=0x40_4100_0f00 expect=OK
wait
reg read FAULT_COUNT expect=3
reg read USED ten=4 expect=model
