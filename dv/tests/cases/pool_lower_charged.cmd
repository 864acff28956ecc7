# POOL_PAGES written while pages are charged: a lower value is refused, a higher one is taken
seed 403
mem read=5..30 write=5..30
pool pages=16
tenant 3 limit=64

data addr=0x40_2000_0000 rows=336
data addr=0x40_2100_0000 rows=336

# Three pages charged to tenant 3
SEQ_NEW ten=3 seq=100
APPEND seq=100 tok=48 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait

# A lower pool is refused and leaves the register as it was, also below the pages in use
engine stop
set POOL_PAGES value=8 resp=slverr
set POOL_PAGES value=3 resp=slverr
set POOL_PAGES value=1 resp=slverr

# A higher pool is taken, and every new page is given out
set POOL_PAGES value=24 resp=okay
engine start
SEQ_NEW ten=3 seq=101
APPEND seq=101 tok=336 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
reg read USED ten=3 expect=24
SEQ_NEW ten=3 seq=102
APPEND seq=102 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait

# With every page freed the pool can be made smaller again
FREE seq=100 expect=OK
FREE seq=101 expect=OK
FREE seq=102 expect=OK
wait
engine stop
set POOL_PAGES value=4 resp=okay
engine start
SEQ_NEW ten=3 seq=200
APPEND seq=200 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=201
APPEND seq=201 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=202
APPEND seq=202 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=203
APPEND seq=203 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=204
APPEND seq=204 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
check
