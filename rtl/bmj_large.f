-f rtl/bmj_files.f
