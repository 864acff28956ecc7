# FOREIGN_SEQUENCE at decode, and its order against MALFORMED_COMMAND
seed 42
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=32
data addr=0x40_2100_0000 rows=32
data addr=0x40_6000_0000 rows=32
data addr=0x40_6100_0000 rows=32
parents addr=0x40_3000_0000 nodes=2 shape=chain
data addr=0x40_3001_0000 rows=2
data addr=0x40_3002_0000 rows=2
data addr=0x40_3003_0000 rows=2

SEQ_NEW ten=3 seq=50
APPEND  seq=50 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=5 seq=51
APPEND  seq=51 tok=20 k=0x40_6000_0000 v=0x40_6100_0000
wait

# Ring tenant, liveness and ownership
SEQ_NEW ten=3 ring=5 seq=52 expect=FOREIGN_SEQUENCE
APPEND seq=60 ten=3 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=FOREIGN_SEQUENCE
APPEND seq=51 ten=3 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=FOREIGN_SEQUENCE
TREE seq=51 ten=3 nodes=2 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=FOREIGN_SEQUENCE
ACCEPT seq=51 ten=3 path= expect=FOREIGN_SEQUENCE
FORK seq=51 ten=3 new=53 expect=FOREIGN_SEQUENCE
FORK seq=50 new=51 expect=FOREIGN_SEQUENCE
SEQ_NEW ten=3 seq=51 expect=FOREIGN_SEQUENCE
FREE seq=51 ten=3 expect=FOREIGN_SEQUENCE
FREE seq=61 ten=3 expect=FOREIGN_SEQUENCE

# Decode step 1 comes before ownership
APPEND seq=51 ten=3 tok=1 k=0x40_6000_0000 v=0x40_6100_0000 expect=MALFORMED_COMMAND
wait

# A sequence freed by its owner is foreign to everyone
FREE seq=50 expect=OK
wait
APPEND seq=50 ten=3 tok=1 k=0x40_2000_0000 v=0x40_2100_0000 expect=FOREIGN_SEQUENCE
APPEND seq=51 tok=1 k=0x40_6000_0000 v=0x40_6100_0000 expect=OK
wait
reg read USED ten=3 expect=0
reg read USED ten=5 expect=model
