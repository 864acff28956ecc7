# APPEND operand ranges that run past the top of the 40-bit space, in a window that WIN_SIZE carries past it
seed 301
mem read=5..30 write=5..30
tenant 0 win=0xff_fff0_0000:0x80_0000_0000

data addr=0xff_fff0_0000 rows=8
data addr=0xff_fff1_0000 rows=8
data addr=0xff_ffff_fe00 rows=2

# K rows that end exactly at the top lie inside the window
SEQ_NEW ten=0 seq=10
APPEND seq=10 tok=2 k=0xff_ffff_fe00 v=0xff_fff0_0000 expect=OK
wait

# K rows past the top, whose second row would be read at address 0
APPEND seq=10 tok=2 k=0xff_ffff_ff00 v=0xff_fff0_0000 expect=MALFORMED_COMMAND
wait

# V rows past the top
APPEND seq=10 tok=2 k=0xff_fff1_0000 v=0xff_ffff_ff00 expect=MALFORMED_COMMAND
wait

# A range far past the top, still below WIN_BASE + WIN_SIZE
APPEND seq=10 tok=8192 k=0xff_fff1_0000 v=0xff_fff0_0000 expect=MALFORMED_COMMAND
wait

# The sequence is unchanged and takes a good APPEND
reg read USED ten=0 expect=1
APPEND seq=10 tok=3 k=0xff_fff1_0000 v=0xff_fff0_0000 expect=OK
wait
FREE seq=10 expect=OK
wait
check
