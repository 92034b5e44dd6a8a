+incdir+../include
