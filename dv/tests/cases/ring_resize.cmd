# A tenant's rings resized between serving steps while another tenant streams: locked sizes,
# refused sizes, ENABLE refused with a size of 0, every index back at 0 after a new size and
# kept after the same size, doorbells taken while the ring is disabled, and seven descriptors
# behind one doorbell
seed 307
pool pages=512
tenant 5 sq=8 cq=4
mem read=10..150 write=10..120 rstall=10 interleave=on reorder=on

data addr=0x40_6000_0000 rows=64
data addr=0x40_6100_0000 rows=64
parents addr=0x40_6400_0000 nodes=12 shape=random
data addr=0x40_6400_1000 rows=24
data addr=0x40_6400_8000 rows=12
data addr=0x40_6400_c000 rows=12
data addr=0x40_8000_0000 rows=600
data addr=0x40_8100_0000 rows=600
parents addr=0x40_8400_0000 nodes=64 shape=random
data addr=0x40_8400_1000 rows=64
data addr=0x40_8400_8000 rows=64
data addr=0x40_8400_c000 rows=64

# Tenant 6 streams for the whole case
SEQ_NEW ten=6 seq=60
APPEND seq=60 tok=600 k=0x40_8000_0000 v=0x40_8100_0000 expect=OK
TREE seq=60 nodes=64 par=0x40_8400_0000 q=0x40_8400_1000 kn=0x40_8400_8000 vn=0x40_8400_c000 out=0x40_8401_0000 expect=OK

# Nine commands wrap the submission ring of 8 and the completion ring of 4
SEQ_NEW ten=5 seq=50
APPEND seq=50 tok=37 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=50 new=51 expect=OK
TREE seq=51 nodes=12 grp=2 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6401_0000 expect=OK
ACCEPT seq=51 path=0,1 expect=OK
FREE seq=50 expect=OK
APPEND seq=51 tok=3 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=51 new=52 expect=OK
FREE seq=52 expect=OK
wait ten=5
reg read SQ_HEAD ten=5 expect=1
reg read CQ_TAIL ten=5 expect=1

# Sizes are locked while the ring is enabled
port write SQ_SIZE ten=5 value=16 resp=slverr
port write CQ_SIZE ten=5 value=16 resp=slverr
port write SQ_BASE_HI ten=5 value=0x41 resp=slverr
reg read SQ_SIZE ten=5 expect=8
reg read CQ_SIZE ten=5 expect=4

# With the ring disabled, sizes that are not 0 or a power of two from 2 to 4,096 are refused,
# and ENABLE is refused while a size is 0
reg write RING_CTRL ten=5 value=0
port write SQ_SIZE ten=5 value=3 resp=slverr
port write SQ_SIZE ten=5 value=1 resp=slverr
port write SQ_SIZE ten=5 value=8192 resp=slverr
port write CQ_SIZE ten=5 value=6144 resp=slverr
port write CQ_SIZE ten=5 value=4097 resp=slverr
reg read SQ_SIZE ten=5 expect=8
reg read CQ_SIZE ten=5 expect=4
port write CQ_SIZE ten=5 value=0
port write RING_CTRL ten=5 value=1 resp=slverr
reg read RING_CTRL ten=5 expect=0
reg read CQ_TAIL ten=5 expect=0
port write DB_CQ_HEAD ten=5 value=0 resp=slverr

# New sizes start both rings over
port ring ten=5 sq=16 cq=32
APPEND seq=51 tok=5 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=51 new=53 expect=OK
TREE seq=53 nodes=12 grp=2 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6402_0000 expect=OK
ACCEPT seq=53 path= expect=OK
FREE seq=53 expect=OK
wait ten=5

# The same sizes keep every index
port ring ten=5 sq=16 cq=32
APPEND seq=51 tok=2 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=51 new=54 expect=OK
wait ten=5

# The smallest rings
port ring ten=5 sq=2 cq=2
FREE seq=54 expect=OK
TREE seq=51 nodes=12 grp=2 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6403_0000 expect=OK
ACCEPT seq=51 path=0 expect=OK
wait ten=5

# Doorbells rung while the ring is disabled are acted on once it is enabled
reg write RING_CTRL ten=5 value=0
APPEND seq=51 tok=4 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
wait cycles=2000
expect pending=1 ten=5
reg read SQ_HEAD ten=5 expect=1
reg write RING_CTRL ten=5 value=1
wait
reg read SQ_HEAD ten=5 expect=0

# Seven descriptors behind one doorbell fill a ring of 8, their tail wrapping past the head
port ring ten=5 sq=8 cq=8
APPEND seq=51 tok=1 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=51 new=55 expect=OK
FREE seq=55 expect=OK
wait ten=5
port hold ten=5
APPEND seq=51 tok=6 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
FORK seq=51 new=55 expect=OK
APPEND seq=55 tok=2 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
TREE seq=51 nodes=12 grp=2 par=0x40_6400_0000 q=0x40_6400_1000 kn=0x40_6400_8000 vn=0x40_6400_c000 out=0x40_6404_0000 expect=OK
ACCEPT seq=51 path=0,3 expect=OK
FREE seq=55 expect=OK
SEQ_NEW ten=5 seq=56
wait cycles=1000
reg read SQ_HEAD ten=5 expect=3
expect pending=7 ten=5
port release ten=5
wait
reg read SQ_HEAD ten=5 expect=2
reg read CQ_TAIL ten=5 expect=2
check
