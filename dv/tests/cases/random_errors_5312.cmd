# random_errors at seed 5312 with forks=25, found by make soak
seed 5312
mem read=10..120 write=10..80 rstall=10 arstall=10 awstall=10 wstall=10

random count=300 tenants=1,3,4,6 seqs=300..347 maxtok=80 bad=5 waits=4 errors=8 forks=25
check
