-GNumAnt=1
