+incdir+rtl/shared
+incdir+rtl/bceq
--timescale 1ns/1ps
--x-assign unique
--x-initial unique
