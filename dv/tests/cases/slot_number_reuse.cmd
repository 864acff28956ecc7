# FREE then FORK reusing the sequence number and table slot while a write-back waits
seed 66
mem read=5..20 write=5..20

data addr=0x40_2000_0000 rows=2048
data addr=0x40_2800_0000 rows=2048
parents addr=0x40_3800_0000 nodes=10 shape=random
data addr=0x40_3800_1000 rows=10
data addr=0x40_3800_8000 rows=10
data addr=0x40_3800_c000 rows=10

SEQ_NEW ten=3 seq=90 bt=0x40_0011_0000
APPEND seq=90 tok=600 k=0x40_2000_0000 v=0x40_2800_0000
SEQ_NEW ten=3 seq=91
APPEND seq=91 tok=40 k=0x40_2002_5800 v=0x40_2802_5800
SEQ_NEW ten=3 seq=154
SEQ_NEW ten=3 seq=218
SEQ_NEW ten=3 seq=282
SEQ_NEW ten=3 seq=346
SEQ_NEW ten=3 seq=410
SEQ_NEW ten=3 seq=474
wait

# Slow write responses, the line of sequence 90 evicted, then FREE and FORK onto its number
mem write=300..500
APPEND seq=154 tok=20 k=0x40_2002_8000 v=0x40_2802_8000
APPEND seq=218 tok=20 k=0x40_2002_9400 v=0x40_2802_9400
APPEND seq=282 tok=20 k=0x40_2002_a800 v=0x40_2802_a800
APPEND seq=346 tok=20 k=0x40_2002_bc00 v=0x40_2802_bc00
APPEND seq=410 tok=20 k=0x40_2002_d000 v=0x40_2802_d000
APPEND seq=474 tok=20 k=0x40_2002_e400 v=0x40_2802_e400
FREE seq=90 expect=OK
FORK seq=91 new=90 bt=0x40_0011_0000 expect=OK
wait

# The new sequence 90 holds the table of sequence 91
mem write=5..20
TREE seq=90 nodes=10 grp=1 par=0x40_3800_0000 q=0x40_3800_1000 kn=0x40_3800_8000 vn=0x40_3800_c000 out=0x40_3802_0000
ACCEPT seq=90 path=0,1
APPEND seq=90 tok=30 k=0x40_2003_e800 v=0x40_2803_e800
wait
check
