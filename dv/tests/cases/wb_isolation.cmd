# Every table write of tenant 3 fails and tenant 3 never frees, while four other tenants append,
# fork and run trees on sequences that share cache sets with its stuck lines
seed 85
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=400
data addr=0x40_2800_0000 rows=400
data addr=0x41_c000_0000 rows=600
data addr=0x41_c100_0000 rows=600
parents addr=0x41_d000_0000 nodes=16 shape=random
data addr=0x41_d000_1000 rows=64
data addr=0x41_d000_8000 rows=16
data addr=0x41_d000_c000 rows=16
data addr=0x41_e000_0000 rows=600
data addr=0x41_e100_0000 rows=600
parents addr=0x41_f000_0000 nodes=12 shape=random
data addr=0x41_f000_1000 rows=36
data addr=0x41_f000_8000 rows=12
data addr=0x41_f000_c000 rows=12
data addr=0x42_0000_0000 rows=600
data addr=0x42_0100_0000 rows=600
parents addr=0x42_1000_0000 nodes=8 shape=random
data addr=0x42_1000_1000 rows=32
data addr=0x42_1000_8000 rows=8
data addr=0x42_1000_c000 rows=8
data addr=0x40_4000_0000 rows=600
data addr=0x40_4100_0000 rows=600
parents addr=0x40_5000_0000 nodes=10 shape=random
data addr=0x40_5000_1000 rows=20
data addr=0x40_5000_8000 rows=10
data addr=0x40_5000_c000 rows=10

# Dirty line 0 of four tables of tenant 3, all in one cache set
SEQ_NEW ten=3 seq=5 bt=0x40_0020_0000
SEQ_NEW ten=3 seq=69 bt=0x40_0020_1000
SEQ_NEW ten=3 seq=133 bt=0x40_0020_2000
SEQ_NEW ten=3 seq=197 bt=0x40_0020_3000
APPEND seq=5 tok=40 k=0x40_2000_0000 v=0x40_2800_0000 expect=OK
APPEND seq=69 tok=30 k=0x40_2000_2800 v=0x40_2800_2800 expect=OK
APPEND seq=133 tok=30 k=0x40_2000_4600 v=0x40_2800_4600 expect=OK
APPEND seq=197 tok=30 k=0x40_2000_6400 v=0x40_2800_6400 expect=OK
wait

# Fail every write to those tables from now on
error write range=0x40_0020_0000..0x40_0020_4000 resp=slverr

# Other tenants take the same set and evict tenant 3's lines
SEQ_NEW ten=0 seq=261
SEQ_NEW ten=1 seq=325
SEQ_NEW ten=2 seq=389
SEQ_NEW ten=4 seq=453
APPEND seq=261 tok=100 k=0x41_c000_0000 v=0x41_c100_0000 expect=OK
APPEND seq=325 tok=120 k=0x41_e000_0000 v=0x41_e100_0000 expect=OK
APPEND seq=389 tok=90 k=0x42_0000_0000 v=0x42_0100_0000 expect=OK
APPEND seq=453 tok=110 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait
reg read FAULT_SEQ ten=3 mask=0x80000000 expect=0x80000000
reg read FAULT_SEQ ten=0 expect=0
reg read FAULT_SEQ ten=1 expect=0
reg read FAULT_SEQ ten=2 expect=0
reg read FAULT_SEQ ten=4 expect=0

# Serving steps of the other tenants beside the stuck lines
FORK seq=261 new=262 expect=OK
FORK seq=325 new=326 expect=OK
FORK seq=389 new=390 expect=OK
FORK seq=453 new=454 expect=OK
TREE seq=262 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d002_0000 expect=OK
TREE seq=326 nodes=12 grp=3 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f002_0000 expect=OK
TREE seq=390 nodes=8 grp=4 par=0x42_1000_0000 q=0x42_1000_1000 kn=0x42_1000_8000 vn=0x42_1000_c000 out=0x42_1002_0000 expect=OK
TREE seq=454 nodes=10 grp=2 par=0x40_5000_0000 q=0x40_5000_1000 kn=0x40_5000_8000 vn=0x40_5000_c000 out=0x40_5002_0000 expect=OK
ACCEPT seq=262 path=0,1 expect=OK
ACCEPT seq=326 path=0,1 expect=OK
ACCEPT seq=390 path=0,1 expect=OK
ACCEPT seq=454 path=0,1 expect=OK
APPEND seq=261 tok=200 k=0x41_c000_6400 v=0x41_c100_6400 expect=OK
APPEND seq=325 tok=220 k=0x41_e000_7800 v=0x41_e100_7800 expect=OK
APPEND seq=389 tok=250 k=0x42_0000_5a00 v=0x42_0100_5a00 expect=OK
APPEND seq=453 tok=240 k=0x40_4000_6e00 v=0x40_4100_6e00 expect=OK
FORK seq=262 new=263 expect=OK
FORK seq=326 new=327 expect=OK
FREE seq=261 expect=OK
FREE seq=325 expect=OK
FREE seq=389 expect=OK
TREE seq=263 nodes=16 grp=4 par=0x41_d000_0000 q=0x41_d000_1000 kn=0x41_d000_8000 vn=0x41_d000_c000 out=0x41_d003_0000 expect=OK
TREE seq=327 nodes=12 grp=3 par=0x41_f000_0000 q=0x41_f000_1000 kn=0x41_f000_8000 vn=0x41_f000_c000 out=0x41_f003_0000 expect=OK
wait
reg read FAULT_SEQ ten=0 expect=0
reg read FAULT_SEQ ten=1 expect=0
reg read FAULT_SEQ ten=2 expect=0
reg read FAULT_SEQ ten=4 expect=0
reg read USED ten=0 expect=model
reg read USED ten=1 expect=model
reg read USED ten=2 expect=model
reg read USED ten=3 expect=model
reg read USED ten=4 expect=model
check
