// Options for building the top-level testbench under Verilator
+incdir+rtl
--x-assign unique
--x-initial unique
