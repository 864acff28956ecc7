# POOL_PAGES lowered from 15 to 1, from 16 to 5 and from 5 to 1 after pages were used and freed in other orders
seed 402
mem read=5..30 write=5..30
pool pages=15
tenant 3 limit=64
tenant 4 limit=64

data addr=0x40_2000_0000 rows=3
data addr=0x40_2100_0000 rows=3
data addr=0x40_4000_0000 rows=3
data addr=0x40_4100_0000 rows=3

# Fifteen pages used by tenant 3 and freed last to first, then a pool of one page
SEQ_NEW ten=3 seq=100
APPEND seq=100 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=101
APPEND seq=101 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=102
APPEND seq=102 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=103
APPEND seq=103 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=104
APPEND seq=104 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=105
APPEND seq=105 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=106
APPEND seq=106 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=107
APPEND seq=107 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=108
APPEND seq=108 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=109
APPEND seq=109 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=110
APPEND seq=110 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=111
APPEND seq=111 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=112
APPEND seq=112 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=113
APPEND seq=113 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=3 seq=114
APPEND seq=114 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
FREE seq=114 expect=OK
wait
FREE seq=113 expect=OK
wait
FREE seq=112 expect=OK
wait
FREE seq=111 expect=OK
wait
FREE seq=110 expect=OK
wait
FREE seq=109 expect=OK
wait
FREE seq=108 expect=OK
wait
FREE seq=107 expect=OK
wait
FREE seq=106 expect=OK
wait
FREE seq=105 expect=OK
wait
FREE seq=104 expect=OK
wait
FREE seq=103 expect=OK
wait
FREE seq=102 expect=OK
wait
FREE seq=101 expect=OK
wait
FREE seq=100 expect=OK
wait
engine stop
set POOL_PAGES value=1 resp=okay
engine start
SEQ_NEW ten=3 seq=200
APPEND seq=200 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=201
APPEND seq=201 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
FREE seq=200 expect=OK
FREE seq=201 expect=OK
wait

# Sixteen pages used by tenants 3 and 4 in turn and freed even sequences first, then a pool of five
engine stop
set POOL_PAGES value=16 resp=okay
engine start
SEQ_NEW ten=3 seq=300
APPEND seq=300 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=301
APPEND seq=301 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=302
APPEND seq=302 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=303
APPEND seq=303 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=304
APPEND seq=304 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=305
APPEND seq=305 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=306
APPEND seq=306 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=307
APPEND seq=307 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=308
APPEND seq=308 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=309
APPEND seq=309 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=310
APPEND seq=310 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=311
APPEND seq=311 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=312
APPEND seq=312 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=313
APPEND seq=313 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
SEQ_NEW ten=3 seq=314
APPEND seq=314 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
SEQ_NEW ten=4 seq=315
APPEND seq=315 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait
FREE seq=300 expect=OK
FREE seq=302 expect=OK
FREE seq=304 expect=OK
FREE seq=306 expect=OK
FREE seq=308 expect=OK
FREE seq=310 expect=OK
FREE seq=312 expect=OK
FREE seq=314 expect=OK
FREE seq=301 expect=OK
FREE seq=303 expect=OK
FREE seq=305 expect=OK
FREE seq=307 expect=OK
FREE seq=309 expect=OK
FREE seq=311 expect=OK
FREE seq=313 expect=OK
FREE seq=315 expect=OK
wait
engine stop
set POOL_PAGES value=5 resp=okay
engine start
SEQ_NEW ten=3 seq=400
APPEND seq=400 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=4 seq=401
APPEND seq=401 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=402
APPEND seq=402 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=4 seq=403
APPEND seq=403 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=404
APPEND seq=404 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
SEQ_NEW ten=4 seq=405
APPEND seq=405 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=POOL_EMPTY
wait

# The five pages freed in the order 2, 0, 4, 1, 3 of their use, then a pool of one page
FREE seq=402 expect=OK
wait
FREE seq=400 expect=OK
wait
FREE seq=404 expect=OK
wait
FREE seq=401 expect=OK
wait
FREE seq=403 expect=OK
FREE seq=405 expect=OK
wait
engine stop
set POOL_PAGES value=1 resp=okay
engine start
SEQ_NEW ten=4 seq=500
APPEND seq=500 tok=3 k=0x40_4000_0000 v=0x40_4100_0000 expect=OK
wait
SEQ_NEW ten=3 seq=501
APPEND seq=501 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
check
