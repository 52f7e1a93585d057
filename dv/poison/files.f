-F ../tb/files.f
