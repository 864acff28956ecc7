# Register port while three tenants stream: counters read against their bounds, locked, read-only,
# unmapped and partial writes refused, rule breaks refused, failed bursts counted, the engine
# disabled and enabled again
seed 304
pool pages=512
mem read=50..300 write=20..200 rstall=10 arstall=10 awstall=10 wstall=10 interleave=on reorder=on
lite stall=20

data addr=0x40_2000_0000 rows=400
data addr=0x40_2100_0000 rows=400
data addr=0x40_4000_0000 rows=300
data addr=0x40_4100_0000 rows=300
data addr=0x40_6000_0000 rows=200
data addr=0x40_6100_0000 rows=200
parents addr=0x40_2400_0000 nodes=64 shape=random
data addr=0x40_2400_1000 rows=64
data addr=0x40_2400_8000 rows=64
data addr=0x40_2400_c000 rows=64
parents addr=0x40_4400_0000 nodes=16 shape=random
data addr=0x40_4400_1000 rows=64
data addr=0x40_4400_8000 rows=16
data addr=0x40_4400_c000 rows=16
parents addr=0x40_6400_0000 nodes=32 shape=chain
data addr=0x40_6400_1000 rows=64
data addr=0x40_6400_8000 rows=32
data addr=0x40_6400_c000 rows=32
data addr=0x40_e000_0000 rows=40
data addr=0x40_e100_0000 rows=40

# Start the traffic and read the counters while it runs
SEQ_NEW ten=3 seq=50
APPEND seq=50 tok=400 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=60
APPEND seq=60 tok=300 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=5 seq=70
APPEND seq=70 tok=200 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
wait fetched ten=3
port busy
port counters
reg read ID expect=0x59445341
port read addr=0x00001 expect=0x59445341
port read addr=0x00003 expect=0x59445341
port read addr=0x00006 expect=0x00010000
port counters

# Unmapped addresses read 0 with SLVERR, and writes there are refused
port read addr=0x0001C expect=0 resp=slverr
port read addr=0x0002C expect=0 resp=slverr
port read addr=0x0003C expect=0 resp=slverr
port read addr=0x00058 expect=0 resp=slverr
port read addr=0x00068 expect=0 resp=slverr
port read addr=0x00FFC expect=0 resp=slverr
port read addr=0x0136C expect=0 resp=slverr
port read addr=0x013FC expect=0 resp=slverr
port read addr=0x02000 expect=0 resp=slverr
port read addr=0x0A5A4 expect=0 resp=slverr
port read addr=0x0FFFC expect=0 resp=slverr
port read addr=0x10008 expect=0 resp=slverr
port read addr=0x13FFC expect=0 resp=slverr
port read addr=0x1F800 expect=0 resp=slverr
port write addr=0x0001C value=1 resp=slverr
port write addr=0x02000 value=1 resp=slverr
port write addr=0x0136C value=1 resp=slverr
port write addr=0x13008 value=1 resp=slverr
port write addr=0x13FFC value=1 prot=0 resp=slverr
port counters

# Read-only registers refuse writes and keep their values
port write ID value=0 resp=slverr
port write VERSION value=0 resp=slverr
port write STATUS value=1 resp=slverr
port write CMD_COUNT value=0 resp=slverr
port write AXI_ERROR_COUNT value=0 resp=slverr
port write DBG_PAGE_INFO value=0 resp=slverr
port write SQ_HEAD ten=3 value=0 resp=slverr
port write SQ_TAIL ten=3 value=0 resp=slverr
port write CQ_HEAD ten=3 value=0 resp=slverr
port write CQ_TAIL ten=3 value=0 resp=slverr
port write USED ten=3 value=0 resp=slverr
port write RING_STATUS ten=3 value=0 resp=slverr
port write FAULT_SEQ ten=3 value=0 resp=slverr
port write ARRAY_CYCLES ten=3 value=0 resp=slverr
reg read ID expect=0x59445341
reg read VERSION expect=0x00010000
port counters

# Settings locked while the engine and the rings are enabled
port write POOL_BASE_LO value=0x2000 resp=slverr
port write POOL_BASE_HI value=0x45 resp=slverr
port write POOL_PAGES value=256 resp=slverr
port write TABLE_BASE_LO value=0x1000 resp=slverr
port write TABLE_SLOTS value=16 resp=slverr
port write SQ_BASE_LO ten=3 value=0x0200_0000 resp=slverr
port write SQ_SIZE ten=3 value=32 resp=slverr
port write CQ_BASE_LO ten=4 value=0x0200_0000 resp=slverr
port write CQ_SIZE ten=4 value=32 resp=slverr
reg read POOL_BASE_LO expect=0
reg read POOL_BASE_HI expect=0x44
reg read POOL_PAGES expect=512
reg read TABLE_BASE_LO expect=0x0010_0000
reg read TABLE_SLOTS expect=1024
reg read SQ_BASE_LO ten=3 expect=0x010C_0000
reg read SQ_SIZE ten=3 expect=64
reg read CQ_BASE_LO ten=4 expect=0x0184_0000
reg read CQ_SIZE ten=4 expect=64

# Values that break a register's rule, reserved bits and partial strobes
port write QUANTUM value=0 resp=slverr
port write QUANTUM value=0x10000 resp=slverr
port write SOFTMAX_SCALE value=0x7F80_0000 resp=slverr
port write SOFTMAX_SCALE value=0xFF80_0000 resp=slverr
port write SOFTMAX_SCALE value=0x7FC0_0001 resp=slverr
port write WEIGHT ten=5 value=256 resp=slverr
port write RESERVE ten=5 value=513 resp=slverr
port write LIMIT ten=5 value=65537 resp=slverr
port write SAVE_BASE_LO ten=5 value=0x0205_0080 resp=slverr
port write MSI_ADDR_LO ten=5 value=0x0000_0142 resp=slverr
port write RING_CTRL ten=5 value=0x5 resp=slverr
port write DBG_PAGE value=512 resp=slverr
port write DB_SQ_TAIL ten=5 value=64 resp=slverr
port write DB_CQ_HEAD ten=5 value=64 resp=slverr
port write DB_SQ_TAIL ten=5 value=0x1003 resp=slverr
port write WEIGHT ten=5 value=2 strobe=0x1 resp=slverr
port write QUANTUM value=0x80 strobe=0x3 resp=slverr
port write QUANTUM value=0x80 strobe=0 resp=slverr
reg read QUANTUM expect=0x100
reg read SOFTMAX_SCALE expect=0x3DB5_04F3
reg read WEIGHT ten=5 expect=1
reg read RESERVE ten=5 expect=0
reg read LIMIT ten=5 expect=512
reg read SAVE_BASE_LO ten=5 expect=0x0205_0000
reg read MSI_ADDR_LO ten=5 expect=0x0000_0140
reg read RING_CTRL ten=5 expect=1
port counters

# Accepted writes while the engine runs, one through a byte address inside the word
port write addr=0x01437 value=3
reg read WEIGHT ten=4 expect=3
port write QUANTUM value=0x40
reg read QUANTUM expect=0x40
port write QUANTUM value=0x100

# A write and a read presented in the same cycle, a read of the written register returning the
# old value or the new
port pair write=WEIGHT read=WEIGHT ten=4 value=2 expect=3,2
reg read WEIGHT ten=4 expect=2
port pair write=QUANTUM read=ID value=0x80 expect=0x59445341
port pair write=QUANTUM read=QUANTUM value=0x100 expect=0x80,0x100
port pair write=ID read=ID value=0 wresp=slverr expect=0x59445341
port pair write=SOFTMAX_SCALE read=SOFTMAX_SCALE value=0x7F80_0000 wresp=slverr expect=0x3DB5_04F3
port pair waddr=0x02000 raddr=0x02004 value=1 wresp=slverr rresp=slverr expect=0
port pair write=DB_SQ_TAIL read=SQ_TAIL ten=5 value=64 wresp=slverr expect=2
port pair write=LIMIT read=USED ten=5 value=65537 wresp=slverr
reg read QUANTUM expect=0x100
reg read LIMIT ten=5 expect=512
port doorbell ten=3
port doorbell ten=4
port counters

# Trees over the appended prefixes, with the counters read while they stream
TREE seq=50 nodes=64 par=0x40_2400_0000 q=0x40_2400_1000 kn=0x40_2400_8000 vn=0x40_2400_c000 out=0x40_2401_0000 expect=OK
TREE seq=60 nodes=16 grp=4 par=0x40_4400_0000 q=0x40_4400_1000 kn=0x40_4400_8000 vn=0x40_4400_c000 out=0x40_4401_0000 expect=OK
TREE seq=70 nodes=32 grp=2 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6401_0000 expect=OK
APPEND seq=50 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=MALFORMED_COMMAND
error read range=0x41_0000_0000..0x41_0000_2000 resp=decerr beat=middle
data addr=0x41_0000_0000 rows=40
data addr=0x41_0100_0000 rows=40
SEQ_NEW ten=10 seq=100
APPEND seq=100 tok=40 k=0x41_0000_0000 v=0x41_0100_0000 expect=AXI_ERROR
port counters
wait fetched ten=5
port busy
port counters
port doorbell ten=5
wait cycles=2000
port counters
wait cycles=2000
port counters

wait
error clear
port counters
# Reserves may add up to the pool less the 64 pages that tenants 3, 4 and 5 hold and no more,
# tried with nothing in flight
reg read USED ten=3 expect=29
reg read USED ten=4 expect=20
reg read USED ten=5 expect=15
tenant 6 reserve=10
port write LIMIT ten=6 value=9 resp=slverr
port write RESERVE ten=7 value=503 resp=slverr
port write RESERVE ten=7 value=439 resp=slverr
port write RESERVE ten=7 value=438
reg read RESERVE ten=7 expect=438
port write RESERVE ten=7 value=0
reg read LIMIT ten=6 expect=512

# With CTRL.ENABLE clear no descriptor is fetched, and the commands in flight still complete
SEQ_NEW ten=9 seq=90
APPEND seq=90 tok=20 k=0x40_e000_0000 v=0x40_e100_0000 expect=OK
wait
reg read SQ_HEAD ten=9 expect=2
reg write CTRL value=0
ACCEPT seq=50 path=0,1,5 expect=OK
APPEND seq=90 tok=20 k=0x40_e000_0000 v=0x40_e100_0000 expect=OK
FREE seq=90 expect=OK
wait cycles=3000
reg read SQ_HEAD ten=9 expect=2
expect pending=2 ten=9
expect pending=1 ten=3
port write POOL_PAGES value=512
reg write CTRL value=1
wait
reg read SQ_HEAD ten=9 expect=4
port counters
ACCEPT seq=60 path= expect=OK
ACCEPT seq=70 path=0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31 expect=OK
wait
port counters
check
