proc
flatten
memory
opt
select -set late o:* %ci*:+[Y,X,CO,RD_DATA] t:* i:* %u %i %co*:+[Y,X,CO,RD_DATA] o:* %i
