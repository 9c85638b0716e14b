Amphora-CDE specification
=========================

Amphora-CDE is a Deflate compression and decompression offload engine: raw Deflate, zlib and
gzip in both directions, compress lanes with match search and Huffman coding, inflate lanes,
64 job queues, a 256-bit AXI4 manager port for DMA and an AXI4-Lite register port.

.. toctree::
   :maxdepth: 1

   architecture
   formats
   registers
   integration
   compression
   inflate
   units/csr
   units/qm
   units/rdma
   units/wdma
   units/seg
   units/place
   units/mlane
   units/tokbuf
   units/htb
   units/enc
   units/ilane
   units/dbg
   synthesis
   testplan
   known_issues
