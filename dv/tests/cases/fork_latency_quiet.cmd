# FORK of a 32,768-token sequence at 500 cycles of memory latency with 10% R stalls, measured at
# the ports with no other tenant: alone, and after a chain of FORK and FREE through 16 sequence
# numbers. fork_latency_500 measures the same two beside the traffic of three other tenants.
# The table is built at a short latency to keep the case short.
seed 62
pool pages=8192
mem read=1..4 write=1..4
watchdog cycles=40000000 hang=2000000

data addr=0x40_2000_0000 rows=32768
data addr=0x40_2800_0000 rows=32768
SEQ_NEW ten=3 seq=1
APPEND seq=1 tok=2048 k=0x40_2000_0000 v=0x40_2800_0000
APPEND seq=1 tok=2048 k=0x40_2008_0000 v=0x40_2808_0000
APPEND seq=1 tok=2048 k=0x40_2010_0000 v=0x40_2810_0000
APPEND seq=1 tok=2048 k=0x40_2018_0000 v=0x40_2818_0000
APPEND seq=1 tok=2048 k=0x40_2020_0000 v=0x40_2820_0000
APPEND seq=1 tok=2048 k=0x40_2028_0000 v=0x40_2828_0000
APPEND seq=1 tok=2048 k=0x40_2030_0000 v=0x40_2830_0000
APPEND seq=1 tok=2048 k=0x40_2038_0000 v=0x40_2838_0000
APPEND seq=1 tok=2048 k=0x40_2040_0000 v=0x40_2840_0000
APPEND seq=1 tok=2048 k=0x40_2048_0000 v=0x40_2848_0000
APPEND seq=1 tok=2048 k=0x40_2050_0000 v=0x40_2850_0000
APPEND seq=1 tok=2048 k=0x40_2058_0000 v=0x40_2858_0000
APPEND seq=1 tok=2048 k=0x40_2060_0000 v=0x40_2860_0000
APPEND seq=1 tok=2048 k=0x40_2068_0000 v=0x40_2868_0000
APPEND seq=1 tok=2048 k=0x40_2070_0000 v=0x40_2870_0000
APPEND seq=1 tok=2048 k=0x40_2078_0000 v=0x40_2878_0000
wait

# Alone
mem read=500..500 write=500..500 rstall=10
measure max_cycles=1500
FORK seq=1 new=2 expect=OK
wait
FREE seq=2 expect=OK
wait

# After FORK and FREE through sequences 20 to 35
FORK seq=1 new=20 expect=OK
wait
FREE seq=1 expect=OK
wait
FORK seq=20 new=21 expect=OK
wait
FREE seq=20 expect=OK
wait
FORK seq=21 new=22 expect=OK
wait
FREE seq=21 expect=OK
wait
FORK seq=22 new=23 expect=OK
wait
FREE seq=22 expect=OK
wait
FORK seq=23 new=24 expect=OK
wait
FREE seq=23 expect=OK
wait
FORK seq=24 new=25 expect=OK
wait
FREE seq=24 expect=OK
wait
FORK seq=25 new=26 expect=OK
wait
FREE seq=25 expect=OK
wait
FORK seq=26 new=27 expect=OK
wait
FREE seq=26 expect=OK
wait
FORK seq=27 new=28 expect=OK
wait
FREE seq=27 expect=OK
wait
FORK seq=28 new=29 expect=OK
wait
FREE seq=28 expect=OK
wait
FORK seq=29 new=30 expect=OK
wait
FREE seq=29 expect=OK
wait
FORK seq=30 new=31 expect=OK
wait
FREE seq=30 expect=OK
wait
FORK seq=31 new=32 expect=OK
wait
FREE seq=31 expect=OK
wait
FORK seq=32 new=33 expect=OK
wait
FREE seq=32 expect=OK
wait
FORK seq=33 new=34 expect=OK
wait
FREE seq=33 expect=OK
wait
FORK seq=34 new=35 expect=OK
wait
FREE seq=34 expect=OK
wait
measure max_cycles=1500
FORK seq=35 new=36 expect=OK
wait
expect seq=35 pages=2
FREE seq=36 expect=OK
FREE seq=35 expect=OK
wait
check
