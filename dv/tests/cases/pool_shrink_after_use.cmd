# POOL_PAGES lowered from 16 to 4 after every page was used and freed: only pages 0 to 3 may be given out
seed 401
mem read=5..30 write=5..30
pool pages=16

data addr=0x40_2000_0000 rows=3
data addr=0x40_2100_0000 rows=3

# Sixteen sequences take one page each, then free them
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
SEQ_NEW ten=3 seq=115
APPEND seq=115 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=OK
wait
reg read USED ten=3 expect=16
FREE seq=100 expect=OK
FREE seq=101 expect=OK
FREE seq=102 expect=OK
FREE seq=103 expect=OK
FREE seq=104 expect=OK
FREE seq=105 expect=OK
FREE seq=106 expect=OK
FREE seq=107 expect=OK
FREE seq=108 expect=OK
FREE seq=109 expect=OK
FREE seq=110 expect=OK
FREE seq=111 expect=OK
FREE seq=112 expect=OK
FREE seq=113 expect=OK
FREE seq=114 expect=OK
FREE seq=115 expect=OK
wait
reg read USED ten=3 expect=0

# Shrink the pool while nothing is charged
engine stop
set POOL_PAGES value=4 resp=okay
engine start

# Six new sequences of one page each: four find pages below POOL_PAGES, two find none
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
SEQ_NEW ten=3 seq=205
APPEND seq=205 tok=3 k=0x40_2000_0000 v=0x40_2100_0000 expect=POOL_EMPTY
wait
reg read USED ten=3 expect=4
check
