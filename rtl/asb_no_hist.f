// Build: no_hist
-F asb_files.f
-GHIST_EN=0
