-GSpyEnable=0
-GTimeWalkEnable=0
-GHistogramEnable=0
-GTriggerEnable=0
-f rtl/hsl_files.f
