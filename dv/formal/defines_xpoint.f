-D MCQ_NUM_PORTS=2
-D MCQ_RAM_KEEP_W=21
-D MCQ_RAM_KEEP_ROWS=16
