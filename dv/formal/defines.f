-D MCQ_NUM_PORTS=4
-D MCQ_RAM_KEEP_ROWS=16
-D MCQ_FORMAL_MAX_WORDS=3
