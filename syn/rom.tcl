# =============================================================================
# rom.tcl : constant tables to logic before the memory check
# =============================================================================

# Tables indexed by a beat or row number would be inferred as ROMs, either
# when the design is read or from their multiplexers during synthesis. They
# hold no state, so they are mapped to logic here and the flow's size check
# sees only RAMs.
memory_collect
memory_map -rom-only
bmuxmap
opt_clean
