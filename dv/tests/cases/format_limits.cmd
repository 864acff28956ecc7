# Command formats at their limits: widest query groups, reserves that add up to the pool, a
# limit used exactly, the largest APPEND refused before any transfer, empty sequences, rings of
# two entries, and the last tenant, sequence number and table slot with an operand window that
# ends exactly at the top of the 40-bit address space
seed 303
pool pages=96
tenant 8 reserve=40 limit=40
tenant 9 reserve=24 limit=65536
tenant 10 reserve=24 limit=32
tenant 11 reserve=8 limit=8 sq=2 cq=2
tenant 15 win=0xFF_F000_0000:0x1000_0000 msi=off
mem read=10..120 write=10..90 rstall=10 awstall=10 wstall=10

# Prefix rows and tree operands of tenant 8 (window 0x40_C000_0000)
data addr=0x40_c000_0000 rows=640
data addr=0x40_c100_0000 rows=640
parents addr=0x40_c400_0000 list=-1
data addr=0x40_c400_1000 rows=64
data addr=0x40_c400_8000 rows=1
data addr=0x40_c400_c000 rows=1
parents addr=0x40_c410_0000 list=-1,0
data addr=0x40_c410_1000 rows=64
data addr=0x40_c410_8000 rows=2
data addr=0x40_c410_c000 rows=2
parents addr=0x40_c420_0000 nodes=4 shape=chain
data addr=0x40_c420_1000 rows=64
data addr=0x40_c420_8000 rows=4
data addr=0x40_c420_c000 rows=4
parents addr=0x40_c430_0000 nodes=16 shape=random
data addr=0x40_c430_1000 rows=64
data addr=0x40_c430_8000 rows=16
data addr=0x40_c430_c000 rows=16

# One node with 64 heads, two with 32 and four with 16 over a 40-token prefix
SEQ_NEW ten=8 seq=300
APPEND seq=300 tok=40 k=0x40_c000_0000 v=0x40_c100_0000 expect=OK
TREE seq=300 nodes=1 grp=64 par=0x40_c400_0000 q=0x40_c400_1000 kn=0x40_c400_8000 vn=0x40_c400_c000 out=0x40_c401_0000 expect=OK
ACCEPT seq=300 path=0 expect=OK
TREE seq=300 nodes=2 grp=32 par=0x40_c410_0000 q=0x40_c410_1000 kn=0x40_c410_8000 vn=0x40_c410_c000 out=0x40_c411_0000 expect=OK
ACCEPT seq=300 path=0,1 expect=OK
TREE seq=300 nodes=4 grp=16 par=0x40_c420_0000 q=0x40_c420_1000 kn=0x40_c420_8000 vn=0x40_c420_c000 out=0x40_c421_0000 expect=OK
ACCEPT seq=300 path=3 expect=OK
TREE seq=300 nodes=3 grp=22 par=0x40_c420_0000 q=0x40_c420_1000 kn=0x40_c420_8000 vn=0x40_c420_c000 out=0x40_c421_0000 expect=MALFORMED_COMMAND
wait
reg read USED ten=8 expect=model

# Tenant 8 fills its limit exactly: 44 tokens held, 595 more make 639 in 40 pages
APPEND seq=300 tok=595 k=0x40_c000_0000 v=0x40_c100_0000 expect=OK
wait
reg read USED ten=8 expect=40
TREE seq=300 nodes=2 grp=32 par=0x40_c410_0000 q=0x40_c410_1000 kn=0x40_c410_8000 vn=0x40_c410_c000 out=0x40_c412_0000 expect=QUOTA_EXCEEDED
APPEND seq=300 tok=2 k=0x40_c000_0000 v=0x40_c100_0000 expect=QUOTA_EXCEEDED
wait

# A FORK at the limit needs no page, but the first write to the shared last page does
FORK seq=300 new=301 expect=OK
APPEND seq=301 tok=1 k=0x40_c000_0000 v=0x40_c100_0000 expect=QUOTA_EXCEEDED
wait
expect seq=300 pages=2
FREE seq=300 expect=OK
wait
expect seq=301 pages=1
reg read USED ten=8 expect=40
APPEND seq=301 tok=1 k=0x40_c000_0000 v=0x40_c100_0000 expect=OK
wait
reg read USED ten=8 expect=40

# Freeing the fork gives the whole limit back, and a tree that needs the last free pages passes
FREE seq=301 expect=OK
wait
reg read USED ten=8 expect=0
SEQ_NEW ten=8 seq=302
APPEND seq=302 tok=624 k=0x40_c000_0000 v=0x40_c100_0000 expect=OK
TREE seq=302 nodes=16 grp=4 par=0x40_c430_0000 q=0x40_c430_1000 kn=0x40_c430_8000 vn=0x40_c430_c000 out=0x40_c431_0000 expect=OK
wait
reg read USED ten=8 expect=40
ACCEPT seq=302 path=0,1 expect=OK
wait
reg read USED ten=8 expect=40

# Reserves add up to the pool: tenant 9 may take its own 24 pages and not one more while the
# other reserves are unused
data addr=0x40_e000_0000 rows=400
data addr=0x40_e100_0000 rows=400
SEQ_NEW ten=9 seq=310
APPEND seq=310 tok=384 k=0x40_e000_0000 v=0x40_e100_0000 expect=OK
wait
APPEND seq=310 tok=1 k=0x40_e000_0000 v=0x40_e100_0000 expect=POOL_EMPTY
wait
reg read USED ten=9 expect=24

# The largest APPEND fails its reservation and makes no transfer
APPEND seq=310 tok=32768 k=0x40_e000_0000 v=0x40_e100_0000 expect=MALFORMED_COMMAND
SEQ_NEW ten=9 seq=311
APPEND seq=311 tok=32768 k=0x40_e000_0000 v=0x40_e100_0000 expect=POOL_EMPTY
tenant 10 limit=2047
data addr=0x41_0000_0000 rows=32
data addr=0x41_0100_0000 rows=32
SEQ_NEW ten=10 seq=320
APPEND seq=320 tok=32768 k=0x41_0000_0000 v=0x41_0100_0000 expect=QUOTA_EXCEEDED
wait
reg read USED ten=9 expect=24
reg read USED ten=10 expect=0

# Tenant 10 still gets its whole reserve
APPEND seq=320 tok=32 k=0x41_0000_0000 v=0x41_0100_0000 expect=OK
wait
reg read USED ten=10 expect=2

# Empty sequences: FORK, a TREE over no prefix, ACCEPT of every node, FREE
parents addr=0x41_0400_0000 nodes=8 shape=random
data addr=0x41_0400_1000 rows=64
data addr=0x41_0400_8000 rows=8
data addr=0x41_0400_c000 rows=8
SEQ_NEW ten=10 seq=321
FORK seq=321 new=322 expect=OK
FREE seq=321 expect=OK
TREE seq=322 nodes=8 grp=8 par=0x41_0400_0000 q=0x41_0400_1000 kn=0x41_0400_8000 vn=0x41_0400_c000 out=0x41_0401_0000 expect=OK
ACCEPT seq=322 path=0,1,2,3,4,5,6,7 expect=OK
ACCEPT seq=322 path= expect=OK
wait
reg read USED ten=10 expect=3
SEQ_NEW ten=10 seq=323
FREE seq=323 expect=OK
FREE seq=322 expect=OK
wait
reg read USED ten=10 expect=2

# A ring of two entries holds one command at a time
data addr=0x41_2000_0000 rows=37
data addr=0x41_2100_0000 rows=37
parents addr=0x41_2400_0000 nodes=23 shape=random
data addr=0x41_2400_1000 rows=46
data addr=0x41_2400_8000 rows=23
data addr=0x41_2400_c000 rows=23
SEQ_NEW ten=11 seq=330
APPEND seq=330 tok=37 k=0x41_2000_0000 v=0x41_2100_0000 expect=OK
FORK seq=330 new=331 expect=OK
TREE seq=331 nodes=23 grp=2 par=0x41_2400_0000 q=0x41_2400_1000 kn=0x41_2400_8000 vn=0x41_2400_c000 out=0x41_2401_0000 expect=OK
ACCEPT seq=331 path=0,2 expect=OK
FREE seq=330 expect=OK
FREE seq=331 expect=OK
wait

# Pages and reserves given back for tenant 15, which sends no message-signalled writes.
# Operand ranges that end at 2^40 pass and ranges that cross it are refused.
FREE seq=302 expect=OK
FREE seq=310 expect=OK
FREE seq=311 expect=OK
wait
tenant 8 reserve=0
tenant 9 reserve=0
data addr=0xFF_FFFF_E000 rows=16
data addr=0xFF_FFFF_F000 rows=16
data addr=0xFF_F000_0000 rows=40
data addr=0xFF_F100_0000 rows=40
parents addr=0xFF_FFFF_A000 nodes=16 shape=random
data addr=0xFF_FFFF_0000 rows=64
data addr=0xFF_FFFF_8000 rows=16
data addr=0xFF_FFFF_9000 rows=16

# Rows from the last 8 KiB of the address space
SEQ_NEW ten=15 seq=511 bt=0x40_004F_F000
APPEND seq=511 tok=16 k=0xFF_FFFF_E000 v=0xFF_FFFF_F000 expect=OK
APPEND seq=511 tok=40 k=0xFF_F000_0000 v=0xFF_F100_0000 expect=OK

# Ranges that cross 2^40 by one row, or start below the window, are refused
APPEND seq=511 tok=2 k=0xFF_FFFF_FF00 v=0xFF_FFFF_F000 expect=MALFORMED_COMMAND
APPEND seq=511 tok=17 k=0xFF_FFFF_E000 v=0xFF_FFFF_F000 expect=MALFORMED_COMMAND
APPEND seq=511 tok=16 k=0xFF_FFFF_E000 v=0xFF_FFFF_F100 expect=MALFORMED_COMMAND
APPEND seq=511 tok=1 k=0xFF_EFFF_FF00 v=0xFF_FFFF_F000 expect=MALFORMED_COMMAND
TREE seq=511 nodes=16 grp=4 par=0xFF_FFFF_A000 q=0xFF_FFFF_0000 kn=0xFF_FFFF_8000 vn=0xFF_FFFF_9000 out=0xFF_FFFF_C100 expect=MALFORMED_COMMAND
TREE seq=511 nodes=16 grp=4 par=0xFF_FFFF_A000 q=0xFF_FFFF_C100 kn=0xFF_FFFF_8000 vn=0xFF_FFFF_9000 out=0xFF_FFFF_4000 expect=MALFORMED_COMMAND
TREE seq=511 nodes=65 grp=1 par=0xFF_FFFF_A000 q=0xFF_FFFF_0000 kn=0xFF_FFFF_8000 vn=0xFF_FFFF_9000 out=0xFF_FFFF_4000 expect=MALFORMED_COMMAND

# A tree whose outputs fill the space up to 2^40, over the rows read from there before
TREE seq=511 nodes=16 grp=4 par=0xFF_FFFF_A000 q=0xFF_FFFF_0000 kn=0xFF_FFFF_8000 vn=0xFF_FFFF_9000 out=0xFF_FFFF_C000 expect=OK
ACCEPT seq=511 path=0,5 expect=OK
FORK seq=511 new=510 expect=OK
FREE seq=511 expect=OK
APPEND seq=510 tok=16 k=0xFF_F000_0000 v=0xFF_F100_0000 expect=OK
wait
reg read USED ten=15 expect=model
reg read MSI_ADDR_LO ten=15 expect=0
reg read MSI_ADDR_HI ten=15 expect=0

# The slot of the freed sequence and its number are taken again
SEQ_NEW ten=15 seq=511 bt=0x40_004F_F000
APPEND seq=511 tok=3 k=0xFF_F000_0000 v=0xFF_F100_0000 expect=OK
FREE seq=510 expect=OK
wait
check
