// Build: default
-F asb_files.f
