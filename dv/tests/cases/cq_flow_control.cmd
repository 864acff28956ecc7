# Completion-ring flow control with 15 of 16 entries unread and three APPENDs queued
seed 49
tenant 3 cq=16
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=64
data addr=0x40_2100_0000 rows=64

SEQ_NEW ten=3 seq=80
APPEND seq=80 tok=16 k=0x40_2000_0000 v=0x40_2100_0000
wait

# Software stops reading, and fifteen completions fill the ring
cq hold ten=3
APPEND seq=80 tok=1 k=0x40_2000_1000 v=0x40_2100_1000
APPEND seq=80 tok=1 k=0x40_2000_1100 v=0x40_2100_1100
APPEND seq=80 tok=1 k=0x40_2000_1200 v=0x40_2100_1200
APPEND seq=80 tok=1 k=0x40_2000_1300 v=0x40_2100_1300
APPEND seq=80 tok=1 k=0x40_2000_1400 v=0x40_2100_1400
APPEND seq=80 tok=1 k=0x40_2000_1500 v=0x40_2100_1500
APPEND seq=80 tok=1 k=0x40_2000_1600 v=0x40_2100_1600
APPEND seq=80 tok=1 k=0x40_2000_1700 v=0x40_2100_1700
APPEND seq=80 tok=1 k=0x40_2000_1800 v=0x40_2100_1800
APPEND seq=80 tok=1 k=0x40_2000_1900 v=0x40_2100_1900
APPEND seq=80 tok=1 k=0x40_2000_1a00 v=0x40_2100_1a00
APPEND seq=80 tok=1 k=0x40_2000_1b00 v=0x40_2100_1b00
APPEND seq=80 tok=1 k=0x40_2000_1c00 v=0x40_2100_1c00
APPEND seq=80 tok=1 k=0x40_2000_1d00 v=0x40_2100_1d00
APPEND seq=80 tok=1 k=0x40_2000_1e00 v=0x40_2100_1e00
wait ten=3

# Three more must not be dispatched
APPEND seq=80 tok=1 k=0x40_2000_2000 v=0x40_2100_2000
APPEND seq=80 tok=1 k=0x40_2000_2100 v=0x40_2100_2100
APPEND seq=80 tok=1 k=0x40_2000_2200 v=0x40_2100_2200
wait cycles=5000
expect pending=3 ten=3

# Reading the entries lets them run
cq release ten=3
wait
reg read USED ten=3 expect=model
