-GNUM_CLANES=2
-GCLANE_BYTES=4
-GNUM_ILANES=1
-GNUM_QUEUES=4
-GAXI_DATA_W=128
-GHASH_BANKS=4
-GHASH_BUCKETS=512
-GCWIN_BYTES=4096
-GTOKBUF_DEPTH=4096
-GRD_OUTSTANDING=8
-GWR_OUTSTANDING=4
-GNUM_COUNTERS=8
-GTRACE_DEPTH=256
