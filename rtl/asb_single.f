// Build: single
-F asb_files.f
-GSCHED_EN=0
