# The order of statuses when a command fails several checks, and a failed walk read that meets a
# count overflow in one FORK
seed 75
mem read=5..30 write=5..30

data addr=0x40_2000_0000 rows=300
data addr=0x40_2100_0000 rows=300
data addr=0x40_6000_0000 rows=32
data addr=0x40_6100_0000 rows=32
parents addr=0x40_3000_0000 nodes=4 shape=chain
parents addr=0x40_3000_0040 list=-1,0,-1,1
data addr=0x40_3001_0000 rows=4
data addr=0x40_3002_0000 rows=4
data addr=0x40_3003_0000 rows=4

SEQ_NEW ten=3 seq=50 bt=0x40_0020_0000
APPEND seq=50 tok=20 k=0x40_2000_0000 v=0x40_2100_0000
SEQ_NEW ten=5 seq=51 bt=0x40_0021_0000
APPEND seq=51 tok=20 k=0x40_6000_0000 v=0x40_6100_0000
wait

# Format before ownership: a misaligned bt, a child of another tenant and a table slot in use
FORK seq=50 new=51 bt=0x40_0022_0800 expect=MALFORMED_COMMAND
FORK seq=51 ten=3 new=52 bt=0x40_0100_0000 expect=MALFORMED_COMMAND

# Ownership before the sequence's state: a live foreign child on a slot in use
FORK seq=50 new=51 bt=0x40_0021_0000 expect=FOREIGN_SEQUENCE
FORK seq=51 ten=3 new=50 bt=0x40_0020_0000 expect=FOREIGN_SEQUENCE

# The sequence's state: child equal to the parent, child live, slot in use
FORK seq=50 new=50 bt=0x40_0022_0000 expect=MALFORMED_COMMAND
FORK seq=50 new=53 bt=0x40_0021_0000 expect=MALFORMED_COMMAND
wait

# Pending draft rows before the tree check and before the reservation
TREE seq=50 nodes=4 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=OK
wait
TREE seq=50 nodes=4 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_COMMAND
tenant 3 limit=2
APPEND seq=50 tok=100 k=0x40_2000_0000 v=0x40_2100_0000 expect=MALFORMED_COMMAND
wait
ACCEPT seq=50 path= expect=OK
wait

# The unit's own order: malformed tree, then quota
TREE seq=50 nodes=4 par=0x40_3000_0040 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 expect=MALFORMED_TREE
APPEND seq=50 tok=100 k=0x40_2000_0000 v=0x40_2100_0000 expect=QUOTA_EXCEEDED
wait
tenant 3 limit=4096
FREE seq=50 expect=OK
wait

# A parent of two table lines whose first page reaches 255 sharers
SEQ_NEW ten=3 seq=200 bt=0x40_0030_0000
APPEND seq=200 tok=300 k=0x40_2000_0000 v=0x40_2100_0000
wait
FORK seq=200 new=201
FORK seq=200 new=202
FORK seq=200 new=203
FORK seq=200 new=204
FORK seq=200 new=205
FORK seq=200 new=206
FORK seq=200 new=207
FORK seq=200 new=208
FORK seq=200 new=209
FORK seq=200 new=210
FORK seq=200 new=211
FORK seq=200 new=212
FORK seq=200 new=213
FORK seq=200 new=214
FORK seq=200 new=215
FORK seq=200 new=216
FORK seq=200 new=217
FORK seq=200 new=218
FORK seq=200 new=219
FORK seq=200 new=220
FORK seq=200 new=221
FORK seq=200 new=222
FORK seq=200 new=223
FORK seq=200 new=224
FORK seq=200 new=225
FORK seq=200 new=226
FORK seq=200 new=227
FORK seq=200 new=228
FORK seq=200 new=229
FORK seq=200 new=230
FORK seq=200 new=231
FORK seq=200 new=232
FORK seq=200 new=233
FORK seq=200 new=234
FORK seq=200 new=235
FORK seq=200 new=236
FORK seq=200 new=237
FORK seq=200 new=238
FORK seq=200 new=239
FORK seq=200 new=240
FORK seq=200 new=241
FORK seq=200 new=242
FORK seq=200 new=243
FORK seq=200 new=244
FORK seq=200 new=245
FORK seq=200 new=246
FORK seq=200 new=247
FORK seq=200 new=248
FORK seq=200 new=249
FORK seq=200 new=250
FORK seq=200 new=251
FORK seq=200 new=252
FORK seq=200 new=253
FORK seq=200 new=254
FORK seq=200 new=255
FORK seq=200 new=256
FORK seq=200 new=257
FORK seq=200 new=258
FORK seq=200 new=259
FORK seq=200 new=260
FORK seq=200 new=261
FORK seq=200 new=262
FORK seq=200 new=263
FORK seq=200 new=264
FORK seq=200 new=265
FORK seq=200 new=266
FORK seq=200 new=267
FORK seq=200 new=268
FORK seq=200 new=269
FORK seq=200 new=270
FORK seq=200 new=271
FORK seq=200 new=272
FORK seq=200 new=273
FORK seq=200 new=274
FORK seq=200 new=275
FORK seq=200 new=276
FORK seq=200 new=277
FORK seq=200 new=278
FORK seq=200 new=279
FORK seq=200 new=280
FORK seq=200 new=281
FORK seq=200 new=282
FORK seq=200 new=283
FORK seq=200 new=284
FORK seq=200 new=285
FORK seq=200 new=286
FORK seq=200 new=287
FORK seq=200 new=288
FORK seq=200 new=289
FORK seq=200 new=290
FORK seq=200 new=291
FORK seq=200 new=292
FORK seq=200 new=293
FORK seq=200 new=294
FORK seq=200 new=295
FORK seq=200 new=296
FORK seq=200 new=297
FORK seq=200 new=298
FORK seq=200 new=299
FORK seq=200 new=300
FORK seq=200 new=301
FORK seq=200 new=302
FORK seq=200 new=303
FORK seq=200 new=304
FORK seq=200 new=305
FORK seq=200 new=306
FORK seq=200 new=307
FORK seq=200 new=308
FORK seq=200 new=309
FORK seq=200 new=310
FORK seq=200 new=311
FORK seq=200 new=312
FORK seq=200 new=313
FORK seq=200 new=314
FORK seq=200 new=315
FORK seq=200 new=316
FORK seq=200 new=317
FORK seq=200 new=318
FORK seq=200 new=319
FORK seq=200 new=320
FORK seq=200 new=321
FORK seq=200 new=322
FORK seq=200 new=323
FORK seq=200 new=324
FORK seq=200 new=325
FORK seq=200 new=326
FORK seq=200 new=327
FORK seq=200 new=328
FORK seq=200 new=329
FORK seq=200 new=330
FORK seq=200 new=331
FORK seq=200 new=332
FORK seq=200 new=333
FORK seq=200 new=334
FORK seq=200 new=335
FORK seq=200 new=336
FORK seq=200 new=337
FORK seq=200 new=338
FORK seq=200 new=339
FORK seq=200 new=340
FORK seq=200 new=341
FORK seq=200 new=342
FORK seq=200 new=343
FORK seq=200 new=344
FORK seq=200 new=345
FORK seq=200 new=346
FORK seq=200 new=347
FORK seq=200 new=348
FORK seq=200 new=349
FORK seq=200 new=350
FORK seq=200 new=351
FORK seq=200 new=352
FORK seq=200 new=353
FORK seq=200 new=354
FORK seq=200 new=355
FORK seq=200 new=356
FORK seq=200 new=357
FORK seq=200 new=358
FORK seq=200 new=359
FORK seq=200 new=360
FORK seq=200 new=361
FORK seq=200 new=362
FORK seq=200 new=363
FORK seq=200 new=364
FORK seq=200 new=365
FORK seq=200 new=366
FORK seq=200 new=367
FORK seq=200 new=368
FORK seq=200 new=369
FORK seq=200 new=370
FORK seq=200 new=371
FORK seq=200 new=372
FORK seq=200 new=373
FORK seq=200 new=374
FORK seq=200 new=375
FORK seq=200 new=376
FORK seq=200 new=377
FORK seq=200 new=378
FORK seq=200 new=379
FORK seq=200 new=380
FORK seq=200 new=381
FORK seq=200 new=382
FORK seq=200 new=383
FORK seq=200 new=384
FORK seq=200 new=385
FORK seq=200 new=386
FORK seq=200 new=387
FORK seq=200 new=388
FORK seq=200 new=389
FORK seq=200 new=390
FORK seq=200 new=391
FORK seq=200 new=392
FORK seq=200 new=393
FORK seq=200 new=394
FORK seq=200 new=395
FORK seq=200 new=396
FORK seq=200 new=397
FORK seq=200 new=398
FORK seq=200 new=399
FORK seq=200 new=400
FORK seq=200 new=401
FORK seq=200 new=402
FORK seq=200 new=403
FORK seq=200 new=404
FORK seq=200 new=405
FORK seq=200 new=406
FORK seq=200 new=407
FORK seq=200 new=408
FORK seq=200 new=409
FORK seq=200 new=410
FORK seq=200 new=411
FORK seq=200 new=412
FORK seq=200 new=413
FORK seq=200 new=414
FORK seq=200 new=415
FORK seq=200 new=416
FORK seq=200 new=417
FORK seq=200 new=418
FORK seq=200 new=419
FORK seq=200 new=420
FORK seq=200 new=421
FORK seq=200 new=422
FORK seq=200 new=423
FORK seq=200 new=424
FORK seq=200 new=425
FORK seq=200 new=426
FORK seq=200 new=427
FORK seq=200 new=428
FORK seq=200 new=429
FORK seq=200 new=430
FORK seq=200 new=431
FORK seq=200 new=432
FORK seq=200 new=433
FORK seq=200 new=434
FORK seq=200 new=435
FORK seq=200 new=436
FORK seq=200 new=437
FORK seq=200 new=438
FORK seq=200 new=439
FORK seq=200 new=440
FORK seq=200 new=441
FORK seq=200 new=442
FORK seq=200 new=443
FORK seq=200 new=444
FORK seq=200 new=445
FORK seq=200 new=446
FORK seq=200 new=447
FORK seq=200 new=448
FORK seq=200 new=449
FORK seq=200 new=450
FORK seq=200 new=451
FORK seq=200 new=452
FORK seq=200 new=453
FORK seq=200 new=454
wait
expect seq=200 pages=255

# The walk's read of the second line fails while the first line overflows: AXI_ERROR wins
error read range=0x40_0030_0020..0x40_0030_0040 count=1 beat=middle
FORK seq=200 new=455
wait
error clear
expect seq=200 pages=255
FORK seq=200 new=455 expect=COUNT_OVERFLOW
wait
FREE seq=454 expect=OK
FORK seq=200 new=455 expect=OK
wait
check
