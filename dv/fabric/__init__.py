"""Python host fabric, GDDR and GPU L1 models of the loopback testbench."""
