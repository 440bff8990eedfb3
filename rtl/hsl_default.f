-GSpyEnable=1
-GTimeWalkEnable=1
-GHistogramEnable=1
-f rtl/hsl_files.f
