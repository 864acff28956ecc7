# A long TREE of one tenant never holds back pages another tenant frees
seed 46
pool pages=176
tenant 2 reserve=20
tenant 1 weight=1
mem read=5..20 write=5..20

data addr=0x41_e000_0000 rows=2400
data addr=0x41_e100_0000 rows=2400
parents addr=0x41_f000_0000 nodes=16 shape=random
data addr=0x41_f001_0000 rows=16
data addr=0x41_f002_0000 rows=16
data addr=0x41_f003_0000 rows=16
data addr=0x42_0000_0000 rows=320
data addr=0x42_0100_0000 rows=320

SEQ_NEW ten=1 seq=10
APPEND seq=10 tok=2400 k=0x41_e000_0000 v=0x41_e100_0000 expect=OK
wait

# Tenant 2 allocates, frees and allocates its reserve again while tenant 1 reads
mem read=300..500 write=50..200 rstall=10
TREE seq=10 nodes=16 par=0x41_f000_0000 q=0x41_f001_0000 kn=0x41_f002_0000 vn=0x41_f003_0000 out=0x41_f004_0000 expect=OK
SEQ_NEW ten=2 seq=20
APPEND seq=20 tok=320 k=0x42_0000_0000 v=0x42_0100_0000 expect=OK
wait ten=2
FREE seq=20 expect=OK
wait ten=2
SEQ_NEW ten=2 seq=21
APPEND seq=21 tok=320 k=0x42_0000_0000 v=0x42_0100_0000 expect=OK
wait ten=2
expect pending=1 ten=1
wait
reg read USED ten=1 expect=151
reg read USED ten=2 expect=20
