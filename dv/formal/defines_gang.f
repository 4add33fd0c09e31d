-D MCQ_NUM_PORTS=4
-D MCQ_RAM_KEEP_ROWS=8
-D MCQ_FORMAL_REGION_WORDS=4
-D MCQ_FORMAL_MAX_WORDS=6
