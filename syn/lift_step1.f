-G Step=1
