# TREE operand ranges that run past the top of the 40-bit space, in a window that WIN_SIZE carries past it
seed 302
mem read=5..30 write=5..30
tenant 0 win=0xff_fff0_0000:0x80_0000_0000

data addr=0xff_fff0_0000 rows=20
data addr=0xff_fff1_0000 rows=20
parents addr=0xff_fff2_0000 list=-1,0
parents addr=0xff_fff2_0040 nodes=17 shape=star
data addr=0xff_fff3_0000 rows=17
data addr=0xff_fff4_0000 rows=17
data addr=0xff_fff5_0000 rows=17
data addr=0xff_ffff_f000 rows=16
data addr=0xff_ffff_fe00 rows=2

SEQ_NEW ten=0 seq=20
APPEND seq=20 tok=20 k=0xff_fff0_0000 v=0xff_fff1_0000 expect=OK
wait

# Output rows that end exactly at the top lie inside the window
TREE seq=20 nodes=2 grp=1 par=0xff_fff2_0000 q=0xff_fff3_0000 kn=0xff_fff4_0000 vn=0xff_fff5_0000 out=0xff_ffff_fe00 expect=OK
ACCEPT seq=20 path= expect=OK
wait

# Output rows past the top, whose second row would be written at address 0
TREE seq=20 nodes=2 grp=1 par=0xff_fff2_0000 q=0xff_fff3_0000 kn=0xff_fff4_0000 vn=0xff_fff5_0000 out=0xff_ffff_ff00 expect=MALFORMED_COMMAND
wait

# Query rows past the top
TREE seq=20 nodes=2 grp=1 par=0xff_fff2_0000 q=0xff_ffff_ff00 kn=0xff_fff4_0000 vn=0xff_fff5_0000 out=0xff_fff6_0000 expect=MALFORMED_COMMAND
wait

# Draft K rows of 17 nodes from the last 4 KiB below the top
TREE seq=20 nodes=17 grp=1 par=0xff_fff2_0040 q=0xff_fff3_0000 kn=0xff_ffff_f000 vn=0xff_fff5_0000 out=0xff_fff6_0000 expect=MALFORMED_COMMAND
wait

# The sequence is unchanged and takes a good TREE
TREE seq=20 nodes=2 grp=1 par=0xff_fff2_0000 q=0xff_fff3_0000 kn=0xff_fff4_0000 vn=0xff_fff5_0000 out=0xff_fff6_0000 expect=OK
ACCEPT seq=20 path=0,1 expect=OK
wait
FREE seq=20 expect=OK
wait
check
