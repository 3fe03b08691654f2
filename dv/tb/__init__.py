# Markab-NTB top-level testbench
