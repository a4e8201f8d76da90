+incdir+rtl/include
+incdir+dv/unit/atom
rtl/atom/grf_atom_alu.v
rtl/atom/grf_atom_seq.v
rtl/atom/grf_atom_dev.v
rtl/atom/grf_atom.v
dv/sva/grf_atom_sva.sv
dv/unit/atom/tb_grf_atom.sv
