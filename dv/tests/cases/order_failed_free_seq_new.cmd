# A FREE whose table walk read fails, then SEQ_NEW of the same number, with the completion path
# held back. The SEQ_NEW waits for the FREE and then finds the sequence still live, so it must
# complete after the FREE with MALFORMED_COMMAND.
seed 4102
pool pages=256
mem read=10..60 write=40..120 awstall=40

data addr=0x40_2000_0000 rows=40
data addr=0x40_2100_0000 rows=40
data addr=0x40_4000_0000 rows=8
data addr=0x40_4100_0000 rows=8

# Build the sequence and a sharer, so that the walk has counts to leave alone
SEQ_NEW ten=3 seq=42 bt=0x40_0032_0000
APPEND seq=42 tok=37 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FORK seq=42 new=43 expect=OK
SEQ_NEW ten=4 seq=202
wait
expect seq=42 pages=2

# Hold the B of tenant 4's next completion and of tenant 3's next MSI
hold write range=0x40_0184_0000..0x40_0184_0400
hold write range=0x40_0000_00c0..0x40_0000_00c4
APPEND seq=202 tok=8 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=44

# The walk read fails on its first beat
error read range=0x40_0032_0000..0x40_0033_0000 count=1 beat=first
FREE seq=42 expect=AXI_ERROR
SEQ_NEW ten=3 seq=42 bt=0x40_0034_0000 expect=MALFORMED_COMMAND
wait cycles=4000
hold release
wait
error clear
expect seq=42 pages=2
reg read USED ten=3 expect=model

# The sequence is still usable and frees cleanly
APPEND seq=42 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
FREE seq=42 expect=OK
SEQ_NEW ten=3 seq=42 bt=0x40_0032_0000 expect=OK
wait
check
