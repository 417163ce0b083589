// Build: no_chase
-F asb_files.f
-GCHASE_EN=0
