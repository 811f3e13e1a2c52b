rtl/mesh/cnk_mesh_pkg.sv
rtl/mesh/cnk_mesh_nodes.sv
rtl/mesh/cnk_mesh_walk.sv
rtl/mesh/cnk_mesh_bounds.sv
rtl/mesh/cnk_mesh.sv
