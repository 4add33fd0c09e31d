`verilator_config

// Compile each column and each port slice once and link them per instance.
// Without this the simulator emits code for every one of the 1,024
// crosspoints, which does not build in useful time at 32 ports. In this
// simulator release a hierarchical block must have no parameters, and no
// checker may be bound to the block itself, because the bind would also land
// on the block's stub.
hier_block -module "mcq_column"
hier_block -module "mcq_port"
