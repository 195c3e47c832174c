+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_energy.v
dv/checkers/bcp_energy_sva.sv
dv/unit/energy/tb.sv
