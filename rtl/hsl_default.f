-GSpyEnable=1
-GTimeWalkEnable=1
-GHistogramEnable=1
-GTriggerEnable=1
-f rtl/hsl_files.f
