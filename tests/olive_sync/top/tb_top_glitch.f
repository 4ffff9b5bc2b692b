# Glitch within one quantum after hard-sync and resync edges, and glitches that move nothing
-f rtl/olive_sync/olive_sync.f
