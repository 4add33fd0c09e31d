-D MCQ_NUM_PORTS=2
-D MCQ_RAM_KEEP_W=21
-D MCQ_RAM_KEEP_ROWS=8
-D MCQ_FORMAL_REGION_WORDS=4
