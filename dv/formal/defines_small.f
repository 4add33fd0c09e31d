-D MCQ_NUM_PORTS=2
-D MCQ_RAM_KEEP_W=72
-D MCQ_RAM_KEEP_ROWS=16
-D MCQ_FORMAL_MAX_WORDS=2
