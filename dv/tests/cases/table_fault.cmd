# A failed block-table write-back marks its sequence with a table fault
seed 68
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=1024
data addr=0x40_2800_0000 rows=1024
parents addr=0x40_3800_0000 nodes=6 shape=random
data addr=0x40_3800_1000 rows=6
data addr=0x40_3800_8000 rows=6
data addr=0x40_3800_c000 rows=6

SEQ_NEW ten=3 seq=5 bt=0x40_0020_0000
SEQ_NEW ten=3 seq=69
SEQ_NEW ten=3 seq=133
SEQ_NEW ten=3 seq=197
SEQ_NEW ten=3 seq=261
SEQ_NEW ten=3 seq=325
SEQ_NEW ten=3 seq=389
SEQ_NEW ten=3 seq=453
APPEND seq=5 tok=40 k=0x40_2000_0000 v=0x40_2800_0000
wait

# Every write to the table of sequence 5 fails, and its dirty line is evicted
error write range=0x40_0020_0000..0x40_0020_1000 resp=slverr
APPEND seq=69 tok=20 k=0x40_2000_2800 v=0x40_2800_2800
APPEND seq=133 tok=20 k=0x40_2000_3c00 v=0x40_2800_3c00
APPEND seq=197 tok=20 k=0x40_2000_5000 v=0x40_2800_5000
APPEND seq=261 tok=20 k=0x40_2000_6400 v=0x40_2800_6400
APPEND seq=325 tok=20 k=0x40_2000_7800 v=0x40_2800_7800
APPEND seq=389 tok=20 k=0x40_2000_8c00 v=0x40_2800_8c00
APPEND seq=453 tok=20 k=0x40_2000_a000 v=0x40_2800_a000
wait
wait cycles=100
reg read FAULT_SEQ ten=3 expect=0x80000005

# Later commands on the sequence fail, except FREE
APPEND seq=5 tok=4 k=0x40_2000_b400 v=0x40_2800_b400 expect=AXI_ERROR
FORK seq=5 new=6 expect=AXI_ERROR
ACCEPT seq=5 path= expect=AXI_ERROR
FREE seq=5 expect=OK
wait
error clear

# The slot and number serve a new sequence
SEQ_NEW ten=3 seq=5 bt=0x40_0020_0000 expect=OK
APPEND seq=5 tok=20 k=0x40_2000_be00 v=0x40_2800_be00 expect=OK
TREE seq=5 nodes=6 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000 expect=OK
ACCEPT seq=5 path=0
wait
check
