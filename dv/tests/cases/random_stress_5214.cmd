# random_stress at another seed, found by make soak
# Keep the random directive on line 12, because its line number is part of its seed
seed 5214
pool pages=160
tenant 0 reserve=8 limit=40
tenant 1 reserve=8 limit=40
tenant 2 reserve=4 limit=30
tenant 3 limit=60
tenant 5 reserve=12 limit=60
mem read=1..400 write=1..300 rstall=25 arstall=30 awstall=30 wstall=30
lite stall=20
random count=400 tenants=0,1,2,3,4,5,6,7 seqs=100..163 maxtok=120 bad=8 waits=3
check
