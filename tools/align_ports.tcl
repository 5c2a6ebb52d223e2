# laypnr: give the virtual port clock the tree's arrival at the registers, and
# keep it so at every later step (the setting is kept in the design database)
align_virtual_clocks -follow
