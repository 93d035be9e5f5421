// Options for building the top-level testbench under Verilator
+incdir+rtl/shared
+incdir+rtl/bcpr
--timescale 1ns/1ps
--x-assign unique
--x-initial unique
