// Library wrappers for RAMs and synchronizers
lib/jnd_ram_sp.v
lib/jnd_ram_1r1w.v
lib/jnd_sync.v
lib/jnd_reset_sync.v
