Guadix-NoC
==========

Guadix-NoC is a wormhole network on chip with AXI4 network interfaces for a
central compute SoC. These documents describe it.

======================  ======================================================
document                contents
======================  ======================================================
Architecture            the design as a whole, its builds, the latency bound
Interface               ports, registers and everything seen at them
Router and mesh         the router and the mesh in detail
Tile                    the units of one node and the boundaries between them
Reorder buffer          the initiator's reorder buffer
Anchor protocol model   the Murphi model of the anchor requests and its results
Design review           faults found in review and the tests that cover them
Known issues            features not built, checks not run, weaknesses
======================  ======================================================
