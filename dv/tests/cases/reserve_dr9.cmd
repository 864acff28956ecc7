# Grants at and across the reserve boundary, with multi-page requests
seed 45
pool pages=64
tenant 3 reserve=8 limit=16
tenant 5 reserve=4
mem read=5..40 write=5..40

data addr=0x41_c000_0000 rows=848
data addr=0x41_c100_0000 rows=848
data addr=0x40_2000_0000 rows=112
data addr=0x40_2100_0000 rows=112
data addr=0x40_6000_0000 rows=80
data addr=0x40_6100_0000 rows=80

# Tenant 0 has no reserve and takes all but the other reserves
SEQ_NEW ten=0 seq=100
APPEND seq=100 tok=832 k=0x41_c000_0000 v=0x41_c100_0000 expect=OK
wait
APPEND seq=100 tok=16 k=0x41_c000_0000 v=0x41_c100_0000 expect=POOL_EMPTY
wait

# Tenant 3 fills seven pages of its reserve, then asks for three at once
SEQ_NEW ten=3 seq=101
APPEND seq=101 tok=112 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=102
APPEND seq=102 tok=48 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
APPEND seq=102 tok=16 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
reg read USED ten=3 expect=8

# Tenant 5 still gets all four pages of its reserve
SEQ_NEW ten=5 seq=103
APPEND seq=103 tok=64 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
wait
APPEND seq=103 tok=16 k=0x40_6000_0000 v=0x40_6100_0000 expect=POOL_EMPTY
wait
APPEND seq=102 tok=16 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait

# The limit is checked before the pool
tenant 3 limit=8
APPEND seq=102 tok=16 k=0x40_2000_0000 v=0x40_2100_0000 expect=QUOTA_EXCEEDED
wait

# With the pool free again, a request across the reserve boundary passes up to the limit
FREE seq=100 expect=OK
wait
tenant 3 limit=12
APPEND seq=102 tok=64 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
APPEND seq=102 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=QUOTA_EXCEEDED
wait
reg read USED ten=3 expect=12
reg read USED ten=5 expect=4
reg read USED ten=0 expect=0
