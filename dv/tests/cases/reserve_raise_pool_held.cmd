# RESERVE raised while another tenant holds the pool: refused while the free pages cannot cover it
seed 501
mem read=5..30 write=5..30
pool pages=10
tenant 0 limit=10
tenant 1 limit=10

data addr=0x41_c000_0000 rows=160
data addr=0x41_c100_0000 rows=160
data addr=0x41_e000_0000 rows=80
data addr=0x41_e100_0000 rows=80

# Tenant 0 takes all ten pages, so a reserve of five for tenant 1 cannot be kept
SEQ_NEW ten=0 seq=1
APPEND seq=1 tok=160 k=0x41_c000_0000 v=0x41_c100_0000 expect=OK
wait
set RESERVE ten=1 value=5 resp=slverr
set RESERVE ten=1 value=1 resp=slverr

# The reserve is still 0, so tenant 1 finds no page
SEQ_NEW ten=1 seq=2
APPEND seq=2 tok=16 k=0x41_e000_0000 v=0x41_e100_0000 expect=POOL_EMPTY
wait

# With five pages free the raise is taken, and tenant 1 gets its five while tenant 0 holds the rest
FREE seq=1 expect=OK
wait
SEQ_NEW ten=0 seq=3
APPEND seq=3 tok=80 k=0x41_c000_0000 v=0x41_c100_0000 expect=OK
wait
set RESERVE ten=1 value=6 resp=slverr
set RESERVE ten=1 value=5 resp=okay
APPEND seq=3 tok=16 k=0x41_c000_0000 v=0x41_c100_0000 expect=POOL_EMPTY
wait
APPEND seq=2 tok=16 k=0x41_e000_0000 v=0x41_e100_0000 expect=OK
wait
APPEND seq=2 tok=64 k=0x41_e000_0000 v=0x41_e100_0000 expect=OK
wait
reg read USED ten=0 expect=5
reg read USED ten=1 expect=5
APPEND seq=2 tok=16 k=0x41_e000_0000 v=0x41_e100_0000 expect=POOL_EMPTY
wait

# Lowering the reserve is always taken
set RESERVE ten=1 value=0 resp=okay
FREE seq=2 expect=OK
FREE seq=3 expect=OK
wait
check
